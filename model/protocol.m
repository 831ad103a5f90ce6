--------------------------------------------------------------------------------
-- protocol.m
-- Message-level model of the slice home node
--------------------------------------------------------------------------------

const
  CLUSTERS   : 3;
  LINES      : 2;
  TRACKERS   : 3;
  KEPT       : 1;
  BI_ENTRIES : 1;
  ENTRIES    : TRACKERS + BI_ENTRIES;
  BUDGET     : 3;
  PROGRESS   : false;
  RETRY_WAIT : 1;

  -- Rule switches. Setting one selects the rule that a design review
  -- replaced, so that its counterexample can be reproduced.
  OLD_STASH_DECLINE  : false;
  OLD_STASH_PRESENCE : false;
  OLD_WB_EARLY       : false;
  OLD_ONE_LANE       : false;
  OLD_SHARED_WAIT    : false;
  OLD_ANSWER_BEHIND  : false;

type
  Cluster     : scalarset(CLUSTERS);
  Line        : scalarset(LINES);
  Entry       : scalarset(ENTRIES);
  Slot        : 0..ENTRIES - 1;
  Depth       : 0..ENTRIES;
  Credit      : 0..1;
  Vector      : array [Cluster] of boolean;

  Opcode      : enum { READ_SHARED, READ_UNIQUE, CLEAN_UNIQUE, WRITE_BACK,
                       EVICT, WRITE_UNIQUE, STASH_WRITE };
  Class       : enum { NORMAL, EVICTION };
  Enables     : enum { FULL, PARTIAL };
  Grant       : enum { GRANT_S, GRANT_E };
  CacheState  : enum { INVALID, SHARED, EXCLUSIVE, MODIFIED };
  ReqPhase    : enum { SENT, RETRIED };
  Snoop       : enum { NO_SNOOP, SNP_SHARED, SNP_UNIQUE, SNP_STASH };
  SnoopResp   : enum { NO_RESP, RESP_I, RESP_S, RESP_PULL, RESP_DATA_I,
                       RESP_DATA_S };
  Response    : enum { NO_RSP, COMP, COMP_DATA, COMP_DBID, RETRY_ACK };
  IoResponse  : enum { NO_IO_RSP, IO_DBID, IO_COMP, IO_RETRY_ACK };
  EntryKind   : enum { GENERAL, RESERVED, BI_TABLE };
  EntryState  : enum { FREE, DECIDE, HELD, BUSY };
  Phase       : enum { WAIT, WAIT_BI, SNOOPING, WAIT_ACK, STASHING,
                       STASH_ACK };
  IoPhase     : enum { IO_IDLE, IO_SENT, IO_RETRIED, IO_WRITING };
  Lane        : enum { NEW_LANE, PRIORITY_LANE };
  Wait        : 0..RETRY_WAIT;

  -- Data is abstracted to one bit per copy: fresh means equal to the golden
  -- value of the line. A store or write makes every other copy stale.
  ClusterLine : record
    state     : CacheState;
    fresh     : boolean;
    pending   : boolean;
    req       : Opcode;
    phase     : ReqPhase;
    cancelled : boolean;
    pull      : boolean;
  end;

  -- Entries are interchangeable apart from their kind, so the entry index
  -- is a scalarset and the kind a field.
  EntryRec : record
    kind      : EntryKind;
    state     : EntryState;
    heldBi    : boolean;
    heldFor   : Entry;
    heldIo    : boolean;
    heldCl    : Cluster;
    heldCls   : Class;
    bi        : boolean;
    op        : Opcode;
    fromIo    : boolean;
    src       : Cluster;
    line      : Line;
    enables   : Enables;
    target    : Cluster;
    phase     : Phase;
    dbidSent  : boolean;
    hasData   : boolean;
    cancelled : boolean;
    fresh     : boolean;
    waiting   : Vector;
    noData    : boolean;
    grant     : Grant;
    present   : Vector;
    unique    : boolean;
  end;

var
  -- clusters and I/O agent
  cache      : array [Cluster] of array [Line] of ClusterLine;
  credit     : array [Cluster] of array [Class] of Credit;
  io         : record
                 phase   : IoPhase;
                 op      : Opcode;
                 line    : Line;
                 enables : Enables;
                 target  : Cluster;
                 credit  : Credit;
               end;

  -- Channels, one slot per source, destination and transaction. Inbound
  -- responses and data are sunk by the home in the step that sends them.
  reqIn      : array [Cluster] of array [Line] of record
                 valid      : boolean;
                 allowRetry : boolean;
               end;
  ioReqIn    : record
                 valid      : boolean;
                 allowRetry : boolean;
               end;
  snpOut     : array [Entry] of array [Cluster] of Snoop;
  rspOut     : array [Cluster] of array [Line] of record
                 kind  : Response;
                 grant : Grant;
                 fresh : boolean;
                 dbid  : Entry;
               end;
  stashOut   : array [Cluster] of array [Line] of record
                 valid : boolean;
                 fresh : boolean;
                 dbid  : Entry;
               end;
  ioRspOut   : record
                 kind : IoResponse;
                 dbid : Entry;
               end;
  grantOut   : array [Cluster] of array [Class] of Credit;
  ioGrantOut : Credit;

  -- home node
  sf         : record
                 valid   : boolean;
                 line    : Line;
                 present : Vector;
                 unique  : boolean;
               end;
  llc        : array [Line] of boolean;
  entry      : array [Entry] of EntryRec;
  chain      : array [Line] of record
                 depth : Depth;
                 slot  : array [Slot] of Entry;
               end;
  owed       : array [Cluster] of array [Class] of Credit;
  ioOwed     : Credit;
  budget     : 0..BUDGET;

  -- REQ lane heads. Requests still in reqIn stand for the lane queues, which
  -- hold at most one request per cluster. own counts the failed steps of this
  -- head alone, wait the count that decides, which the old rule shares
  -- through carried. carried stays 0 under the current rule, so that it adds
  -- no states.
  lane       : array [Lane] of record
                 valid      : boolean;
                 fromIo     : boolean;
                 src        : Cluster;
                 line       : Line;
                 allowRetry : boolean;
                 cls        : Class;
                 own        : Wait;
                 wait       : Wait;
               end;
  carried    : Wait;

--------------------------------------------------------------------------------
-- Helpers
--------------------------------------------------------------------------------

function laneOf(allowRetry : boolean; cls : Class) : Lane;
begin
  if OLD_ONE_LANE | (allowRetry & cls = NORMAL) then
    return NEW_LANE;
  end;
  return PRIORITY_LANE;
end;

function classOf(op : Opcode) : Class;
begin
  if op = WRITE_BACK | op = EVICT then
    return EVICTION;
  end;
  return NORMAL;
end;

function serves(t : Entry; cls : Class) : boolean;
begin
  return entry[t].kind = GENERAL | (entry[t].kind = RESERVED & cls = EVICTION);
end;

function isHead(e : Entry) : boolean;
begin
  return entry[e].state = BUSY
       & chain[entry[e].line].depth > 0
       & chain[entry[e].line].slot[0] = e;
end;

function passed(e : Entry) : boolean;
begin
  return !entry[e].bi & entry[e].phase != WAIT & entry[e].phase != WAIT_BI;
end;

function needsData(e : Entry) : boolean;
begin
  return entry[e].op = WRITE_BACK | entry[e].op = WRITE_UNIQUE
       | entry[e].op = STASH_WRITE;
end;

function snoopsDone(e : Entry) : boolean;
begin
  return forall c : Cluster do !entry[e].waiting[c] end;
end;

-- a pass that waits for a BI resource and has no tracker held for it yet
function unserved(w : Entry) : boolean;
begin
  return entry[w].state = BUSY & !entry[w].bi & entry[w].phase = WAIT_BI
       & !exists t : Entry do
            entry[t].state = HELD & entry[t].heldBi & entry[t].heldFor = w
          end;
end;

function anyUnserved() : boolean;
begin
  return exists w : Entry do unserved(w) end;
end;

-- while a pass waits for a BI tracker no grant is sent and no request admitted
function passWaiting() : boolean;
begin
  return exists w : Entry do
           entry[w].state = BUSY & !entry[w].bi & entry[w].phase = WAIT_BI
         end;
end;

function grantable(t : Entry) : boolean;
begin
  return (ioOwed > 0 & serves(t, NORMAL))
       | exists c : Cluster do
           exists k : Class do owed[c][k] > 0 & serves(t, k) end
         end;
end;

-- no freed tracker is waiting for its decision
function settled() : boolean;
begin
  return forall t : Entry do entry[t].state != DECIDE end;
end;

-- BI table first, then a tracker held for this pass, then any free tracker
procedure findBi(e : Entry; var found : boolean; var b : Entry);
begin
  found := false;
  for t : Entry do
    if !found & entry[t].kind = BI_TABLE & entry[t].state = FREE then
      found := true;
      b     := t;
    end;
  end;
  for t : Entry do
    if !found & entry[t].state = HELD & entry[t].heldBi & entry[t].heldFor = e then
      found := true;
      b     := t;
    end;
  end;
  for t : Entry do
    if !found & entry[t].kind != BI_TABLE & entry[t].state = FREE then
      found := true;
      b     := t;
    end;
  end;
end;

function biAvailable(e : Entry) : boolean;
begin
  return exists t : Entry do
           (entry[t].state = FREE)
           | (entry[t].state = HELD & entry[t].heldBi & entry[t].heldFor = e)
         end;
end;

procedure findFree(cls : Class; var found : boolean; var t : Entry);
begin
  found := false;
  for f : Entry do
    if !found & serves(f, cls) & entry[f].state = FREE then
      found := true;
      t     := f;
    end;
  end;
end;

procedure findHeld(c : Cluster; cls : Class; var found : boolean; var t : Entry);
begin
  found := false;
  for f : Entry do
    if !found & entry[f].state = HELD & !entry[f].heldBi & !entry[f].heldIo
     & entry[f].heldCl = c & entry[f].heldCls = cls then
      found := true;
      t     := f;
    end;
  end;
end;

procedure findHeldIo(var found : boolean; var t : Entry);
begin
  found := false;
  for f : Entry do
    if !found & entry[f].state = HELD & !entry[f].heldBi & entry[f].heldIo then
      found := true;
      t     := f;
    end;
  end;
end;

-- a store or write of line l makes every other copy stale
procedure staleCopies(l : Line);
begin
  llc[l] := false;
  for c : Cluster do
    if cache[c][l].state != INVALID then
      cache[c][l].fresh := false;
    end;
    if rspOut[c][l].kind = COMP_DATA then
      rspOut[c][l].fresh := false;
    end;
    if stashOut[c][l].valid then
      stashOut[c][l].fresh := false;
    end;
  end;
  for e : Entry do
    if entry[e].state = BUSY & entry[e].line = l then
      if !entry[e].bi & entry[e].op = WRITE_BACK
       & entry[e].hasData & !entry[e].cancelled then
        entry[e].fresh := false;
      end;
    end;
  end;
end;

--------------------------------------------------------------------------------
-- Snoops and chains
--------------------------------------------------------------------------------

procedure sendSnoop(e : Entry; c : Cluster; kind : Snoop);
begin
  assert snpOut[e][c] = NO_SNOOP "snoop slot busy";
  snpOut[e][c] := kind;
  entry[e].waiting[c] := true;
end;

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

-- What a transaction does in the cycle it becomes the active one of its
-- line: a WriteBack is answered, a BI sends its snoops.
procedure activate(l : Line);
var h : Entry;
begin
  if chain[l].depth > 0 then
    h := chain[l].slot[0];
    if entry[h].bi then
      if entry[h].phase = WAIT then
        assert exists c : Cluster do entry[h].present[c] end "BI with an empty vector";
        for c : Cluster do
          if entry[h].present[c] then
            sendSnoop(h, c, SNP_UNIQUE);
          end;
        end;
        entry[h].phase := SNOOPING;
      end;
    elsif entry[h].op = WRITE_BACK & !entry[h].dbidSent then
      assert rspOut[entry[h].src][l].kind = NO_RSP "response slot busy";
      rspOut[entry[h].src][l].kind := COMP_DBID;
      rspOut[entry[h].src][l].dbid := h;
      entry[h].dbidSent := true;
    end;
  end;
end;

-- after the last tracker whose pass is done, or at the head
procedure placeBi(l : Line; b : Entry);
begin
  if chain[l].depth > 0 & passed(chain[l].slot[0]) then
    chainInsert(l, 1, b);
  else
    if chain[l].depth > 0 then
      assert entry[chain[l].slot[0]].phase = WAIT "BI overtakes a pass in replay";
    end;
    chainInsert(l, 0, b);
    activate(l);
  end;
end;

--------------------------------------------------------------------------------
-- Entry life
--------------------------------------------------------------------------------

-- a freed tracker with a waiting pass or an owed grant is decided next
procedure release(t : Entry);
var k : EntryKind;
begin
  k := entry[t].kind;
  undefine entry[t];
  entry[t].kind  := k;
  entry[t].state := FREE;
  if k != BI_TABLE & (anyUnserved() | (grantable(t) & !passWaiting())) then
    entry[t].state := DECIDE;
  end;
end;

procedure retire(e : Entry);
var l : Line;
begin
  l := entry[e].line;
  assert chain[l].depth > 0 & chain[l].slot[0] = e "retire of an inactive transaction";
  chainPop(l);
  release(e);
  activate(l);
end;

procedure allocate(t : Entry; op : Opcode; l : Line);
var k : EntryKind;
begin
  k := entry[t].kind;
  undefine entry[t];
  entry[t].kind     := k;
  entry[t].state    := BUSY;
  entry[t].bi       := false;
  entry[t].op       := op;
  entry[t].line     := l;
  entry[t].phase    := WAIT;
  entry[t].dbidSent := false;
  entry[t].hasData  := false;
  for d : Cluster do
    entry[t].waiting[d] := false;
  end;
  chainInsert(l, chain[l].depth, t);
end;

procedure allocateCluster(t : Entry; c : Cluster; l : Line);
begin
  allocate(t, cache[c][l].req, l);
  entry[t].fromIo := false;
  entry[t].src    := c;
  if cache[c][l].req = WRITE_BACK & OLD_WB_EARLY then
    assert rspOut[c][l].kind = NO_RSP "response slot busy";
    rspOut[c][l].kind := COMP_DBID;
    rspOut[c][l].dbid := t;
    entry[t].dbidSent := true;
  end;
  activate(l);
end;

-- DBIDResp goes out at allocation, even for a chained write
procedure allocateIo(t : Entry);
begin
  allocate(t, io.op, io.line);
  entry[t].fromIo  := true;
  entry[t].enables := io.enables;
  if io.op = STASH_WRITE then
    entry[t].target := io.target;
  end;
  assert ioRspOut.kind = NO_IO_RSP "I/O response slot busy";
  ioRspOut.kind := IO_DBID;
  ioRspOut.dbid := t;
  entry[t].dbidSent := true;
end;

procedure writeSf(l : Line; vec : Vector; uniq : boolean);
begin
  if exists c : Cluster do vec[c] end then
    assert !sf.valid | sf.line = l "SF entry overwritten without BI";
    sf.valid   := true;
    sf.line    := l;
    sf.present := vec;
    sf.unique  := uniq;
  else
    if sf.valid & sf.line = l then
      undefine sf;
      sf.valid := false;
    end;
  end;
end;

-- all snoop responses are in
procedure snoopsComplete(e : Entry);
var l : Line; src : Cluster; base : boolean;
begin
  l := entry[e].line;
  if entry[e].bi then
    retire(e);
  else
    switch entry[e].op
    case READ_SHARED, READ_UNIQUE, CLEAN_UNIQUE:
      src := entry[e].src;
      assert rspOut[src][l].kind = NO_RSP "response slot busy";
      if entry[e].noData then
        rspOut[src][l].kind := COMP;
      else
        rspOut[src][l].kind  := COMP_DATA;
        rspOut[src][l].grant := entry[e].grant;
        rspOut[src][l].fresh := llc[l];
      end;
      rspOut[src][l].dbid := e;
      entry[e].phase := WAIT_ACK;
    case WRITE_UNIQUE, STASH_WRITE:
      -- The write takes its place in the line's order here. A partial write
      -- is fresh only if the bytes it merges with are.
      base := llc[l];
      staleCopies(l);
      llc[l] := entry[e].enables = FULL | base;
      assert ioRspOut.kind = NO_IO_RSP "I/O response slot busy";
      ioRspOut.kind := IO_COMP;
      undefine ioRspOut.dbid;
      if entry[e].op = WRITE_UNIQUE then
        retire(e);
      else
        sendSnoop(e, entry[e].target, SNP_STASH);
        entry[e].phase := STASHING;
      end;
    else
      error "snoops completed for an opcode that does not snoop";
    end;
  end;
end;

--------------------------------------------------------------------------------
-- Tag-pipeline pass, atomic at this level
--------------------------------------------------------------------------------

procedure doPass(e : Entry);
var
  l      : Line;
  op     : Opcode;
  src    : Cluster;
  hit    : boolean;
  others : boolean;
  b      : Entry;
  found  : boolean;
  k      : EntryKind;
  vec    : Vector;
  uniq   : boolean;
  replay : boolean;
begin
  l      := entry[e].line;
  op     := entry[e].op;
  if !entry[e].fromIo then
    src := entry[e].src;
  end;
  hit    := sf.valid & sf.line = l;
  replay := false;

  -- SF victim and BI
  if (op = READ_SHARED | op = READ_UNIQUE | op = CLEAN_UNIQUE | op = STASH_WRITE)
   & !hit & sf.valid then
    findBi(e, found, b);
    if !found then
      replay := true;
    else
      k := entry[b].kind;
      undefine entry[b];
      entry[b].kind    := k;
      entry[b].state   := BUSY;
      entry[b].bi      := true;
      entry[b].line    := sf.line;
      entry[b].present := sf.present;
      entry[b].unique  := sf.unique;
      entry[b].phase   := WAIT;
      for d : Cluster do
        entry[b].waiting[d] := false;
      end;
      placeBi(sf.line, b);
      undefine sf;
      sf.valid := false;
    end;
  end;

  if replay then
    entry[e].phase := WAIT_BI;
  else
    -- a tracker held for this pass and not used goes back
    for t : Entry do
      if entry[t].state = HELD & entry[t].heldBi & entry[t].heldFor = e then
        release(t);
      end;
    end;

    for c : Cluster do
      vec[c] := hit & sf.present[c];
    end;
    uniq := hit & sf.unique;
    entry[e].phase := SNOOPING;

    switch op
    case READ_SHARED:
      entry[e].noData := false;
      others := exists c : Cluster do c != src & vec[c] end;
      if uniq & others then
        for c : Cluster do
          if c != src & vec[c] then
            sendSnoop(e, c, SNP_SHARED);
          end;
        end;
      end;
      if others then
        entry[e].grant := GRANT_S;
      else
        entry[e].grant := GRANT_E;
      end;
      vec[src] := true;
      writeSf(l, vec, !others);
    case READ_UNIQUE, CLEAN_UNIQUE:
      entry[e].noData := op = CLEAN_UNIQUE & vec[src];
      entry[e].grant  := GRANT_E;
      for c : Cluster do
        if c != src & vec[c] then
          sendSnoop(e, c, SNP_UNIQUE);
        end;
        vec[c] := c = src;
      end;
      writeSf(l, vec, true);
    case WRITE_BACK, EVICT:
      if hit then
        vec[src] := false;
        writeSf(l, vec, uniq);
      end;
      if op = WRITE_BACK then
        if !entry[e].cancelled then
          llc[l] := entry[e].fresh;
        end;
      else
        assert rspOut[src][l].kind = NO_RSP "response slot busy";
        rspOut[src][l].kind := COMP;
        undefine rspOut[src][l].dbid;
      end;
      retire(e);
    case WRITE_UNIQUE, STASH_WRITE:
      for c : Cluster do
        if vec[c] then
          sendSnoop(e, c, SNP_UNIQUE);
        end;
        vec[c] := op = STASH_WRITE & c = entry[e].target;
      end;
      if op = STASH_WRITE | hit then
        writeSf(l, vec, true);
      end;
    end;

    if op != WRITE_BACK & op != EVICT & snoopsDone(e) then
      snoopsComplete(e);
    end;
  end;
end;

--------------------------------------------------------------------------------
-- Start state
--------------------------------------------------------------------------------

procedure reset();
var n : 0..ENTRIES;
begin
  undefine cache;
  undefine credit;
  undefine io;
  undefine reqIn;
  undefine ioReqIn;
  undefine rspOut;
  undefine stashOut;
  undefine ioRspOut;
  undefine sf;
  undefine entry;
  undefine chain;

  for c : Cluster do
    for l : Line do
      cache[c][l].state    := INVALID;
      cache[c][l].pending  := false;
      cache[c][l].pull     := false;
      reqIn[c][l].valid    := false;
      rspOut[c][l].kind    := NO_RSP;
      stashOut[c][l].valid := false;
    end;
    for k : Class do
      credit[c][k]   := 0;
      grantOut[c][k] := 0;
      owed[c][k]     := 0;
    end;
  end;
  io.phase      := IO_IDLE;
  io.credit     := 0;
  ioReqIn.valid := false;
  ioRspOut.kind := NO_IO_RSP;
  ioGrantOut    := 0;
  ioOwed        := 0;
  undefine lane;
  for k : Lane do
    lane[k].valid := false;
  end;
  carried := 0;

  n := 0;
  for e : Entry do
    if n < TRACKERS - KEPT then
      entry[e].kind := GENERAL;
    elsif n < TRACKERS then
      entry[e].kind := RESERVED;
    else
      entry[e].kind := BI_TABLE;
    end;
    n := n + 1;
    entry[e].state := FREE;
    for c : Cluster do
      snpOut[e][c] := NO_SNOOP;
    end;
  end;

  budget   := BUDGET;
  sf.valid := false;
  for l : Line do
    chain[l].depth := 0;
    llc[l]         := true;
  end;
end;

startstate "reset"
begin
  reset();
end;

-- Warm starts stand in for the requests that would fill the caches.
ruleset l : Line; a : Cluster do
  startstate "exclusive line"
  begin
    reset();
    cache[a][l].state := EXCLUSIVE;
    cache[a][l].fresh := true;
    sf.valid          := true;
    sf.line           := l;
    for c : Cluster do
      sf.present[c] := c = a;
    end;
    sf.unique := true;
  end;

  startstate "modified line"
  begin
    reset();
    cache[a][l].state := MODIFIED;
    cache[a][l].fresh := true;
    llc[l]            := false;
    sf.valid          := true;
    sf.line           := l;
    for c : Cluster do
      sf.present[c] := c = a;
    end;
    sf.unique := true;
  end;

  ruleset b : Cluster do
    startstate "shared line"
    begin
      reset();
      cache[a][l].state := SHARED;
      cache[a][l].fresh := true;
      cache[b][l].state := SHARED;
      cache[b][l].fresh := true;
      sf.valid          := true;
      sf.line           := l;
      for c : Cluster do
        sf.present[c] := c = a | c = b;
      end;
      sf.unique := false;
    end;
  end;
end;

--------------------------------------------------------------------------------
-- Home: inbound responses and data
--------------------------------------------------------------------------------

-- CBWriteData or WriteData
procedure homeData(e : Entry; cancelled : boolean; fresh : boolean);
begin
  assert entry[e].state = BUSY & !entry[e].bi & needsData(e)
       & !entry[e].hasData "unexpected data";
  entry[e].hasData   := true;
  entry[e].cancelled := cancelled;
  if entry[e].op = WRITE_BACK & !cancelled then
    entry[e].fresh := fresh;
  end;
end;

procedure homeCompAck(e : Entry);
begin
  assert entry[e].state = BUSY
       & (entry[e].phase = WAIT_ACK | entry[e].phase = STASH_ACK) "unexpected CompAck";
  retire(e);
end;

-- SnpResp or SnpRespData
procedure homeSnoopResponse(e : Entry; c : Cluster; kind : SnoopResp; fresh : boolean);
var l : Line;
begin
  assert entry[e].state = BUSY & entry[e].waiting[c] "unexpected snoop response";
  l := entry[e].line;
  entry[e].waiting[c] := false;

  if entry[e].phase = SNOOPING then
    assert kind != RESP_PULL "pull outside a stash";
    -- dirty data is absorbed by the LLC
    if kind = RESP_DATA_I | kind = RESP_DATA_S then
      llc[l] := fresh;
    end;
    if snoopsDone(e) then
      snoopsComplete(e);
    end;
  else
    assert entry[e].phase = STASHING & c = entry[e].target
         & (kind = RESP_I | kind = RESP_PULL) "unexpected stash response";
    if kind = RESP_PULL then
      assert !stashOut[c][l].valid "stash data slot busy";
      stashOut[c][l].valid := true;
      stashOut[c][l].fresh := llc[l];
      stashOut[c][l].dbid  := e;
      entry[e].phase := STASH_ACK;
    else
      -- second pass of a declined stash
      if !OLD_STASH_PRESENCE & sf.valid & sf.line = l then
        sf.present[c] := false;
        if !exists d : Cluster do sf.present[d] end then
          undefine sf;
          sf.valid := false;
        end;
      end;
      retire(e);
    end;
  end;
end;

--------------------------------------------------------------------------------
-- Clusters
--------------------------------------------------------------------------------

function canIssue(c : Cluster; l : Line) : boolean;
begin
  return budget > 0 & !cache[c][l].pull
       & (forall m : Line do !cache[c][m].pending end)
       & settled();
end;

procedure issue(c : Cluster; l : Line; op : Opcode);
begin
  assert !reqIn[c][l].valid "request slot busy";
  cache[c][l].pending := true;
  cache[c][l].req     := op;
  cache[c][l].phase   := SENT;
  if op = WRITE_BACK then
    cache[c][l].cancelled := false;
  end;
  if op = EVICT then
    cache[c][l].state := INVALID;
    undefine cache[c][l].fresh;
  end;
  reqIn[c][l].valid      := true;
  reqIn[c][l].allowRetry := true;
  budget := budget - 1;
end;

procedure resend(c : Cluster; l : Line);
begin
  assert !reqIn[c][l].valid "request slot busy";
  cache[c][l].phase      := SENT;
  reqIn[c][l].valid      := true;
  reqIn[c][l].allowRetry := false;
end;

procedure finish(c : Cluster; l : Line);
begin
  cache[c][l].pending := false;
  undefine cache[c][l].req;
  undefine cache[c][l].phase;
  undefine cache[c][l].cancelled;
end;

ruleset c : Cluster; l : Line do

  -- local events
  -- a further store in M changes no copy's freshness
  rule "store"
    cache[c][l].state = EXCLUSIVE & settled()
  ==>
  var own : boolean;
  begin
    own := cache[c][l].fresh;
    staleCopies(l);
    cache[c][l].state := MODIFIED;
    cache[c][l].fresh := own;
  end;

  rule "silent drop"
    (cache[c][l].state = SHARED | cache[c][l].state = EXCLUSIVE)
    & !cache[c][l].pending & !cache[c][l].pull & settled()
  ==>
  begin
    cache[c][l].state := INVALID;
    undefine cache[c][l].fresh;
  end;

  -- requests
  rule "send ReadShared"
    cache[c][l].state = INVALID & canIssue(c, l)
  ==>
  begin
    issue(c, l, READ_SHARED);
  end;

  rule "send ReadUnique"
    cache[c][l].state = INVALID & canIssue(c, l)
  ==>
  begin
    issue(c, l, READ_UNIQUE);
  end;

  rule "send CleanUnique"
    cache[c][l].state = SHARED & canIssue(c, l)
  ==>
  begin
    issue(c, l, CLEAN_UNIQUE);
  end;

  rule "send WriteBack"
    cache[c][l].state = MODIFIED & canIssue(c, l)
  ==>
  begin
    issue(c, l, WRITE_BACK);
  end;

  rule "send Evict"
    (cache[c][l].state = SHARED | cache[c][l].state = EXCLUSIVE) & canIssue(c, l)
  ==>
  begin
    issue(c, l, EVICT);
  end;

  -- responses from the home
  rule "receive response"
    rspOut[c][l].kind != NO_RSP & settled()
  ==>
  var dbid : Entry; k : Class; kind : Response;
  begin
    kind := rspOut[c][l].kind;
    if kind = COMP_DBID | kind = COMP_DATA
     | (kind = COMP & cache[c][l].pending & cache[c][l].req = CLEAN_UNIQUE) then
      dbid := rspOut[c][l].dbid;
    end;
    switch kind
    case RETRY_ACK:
      assert cache[c][l].pending & cache[c][l].phase = SENT "unexpected RetryAck";
      k := classOf(cache[c][l].req);
      if credit[c][k] > 0 then
        credit[c][k] := 0;
        resend(c, l);
      else
        cache[c][l].phase := RETRIED;
      end;
      undefine rspOut[c][l];
      rspOut[c][l].kind := NO_RSP;
    case COMP_DBID:
      assert cache[c][l].pending & cache[c][l].req = WRITE_BACK
           & cache[c][l].phase = SENT "unexpected CompDBIDResp";
      undefine rspOut[c][l];
      rspOut[c][l].kind := NO_RSP;
      if cache[c][l].cancelled then
        homeData(dbid, true, false);
      else
        homeData(dbid, false, cache[c][l].fresh);
      end;
      cache[c][l].state := INVALID;
      undefine cache[c][l].fresh;
      finish(c, l);
    case COMP_DATA:
      assert cache[c][l].pending & cache[c][l].phase = SENT
           & (cache[c][l].req = READ_SHARED | cache[c][l].req = READ_UNIQUE
              | cache[c][l].req = CLEAN_UNIQUE) "unexpected CompData";
      if rspOut[c][l].grant = GRANT_S then
        cache[c][l].state := SHARED;
      else
        cache[c][l].state := EXCLUSIVE;
      end;
      cache[c][l].fresh := rspOut[c][l].fresh;
      undefine rspOut[c][l];
      rspOut[c][l].kind := NO_RSP;
      finish(c, l);
      homeCompAck(dbid);
    case COMP:
      assert cache[c][l].pending & cache[c][l].phase = SENT
           & (cache[c][l].req = EVICT | cache[c][l].req = CLEAN_UNIQUE) "unexpected Comp";
      undefine rspOut[c][l];
      rspOut[c][l].kind := NO_RSP;
      if cache[c][l].req = CLEAN_UNIQUE then
        assert cache[c][l].state = SHARED "CleanUnique completed without data";
        cache[c][l].state := EXCLUSIVE;
        finish(c, l);
        homeCompAck(dbid);
      else
        finish(c, l);
      end;
    end;
  end;

  rule "receive stash data"
    stashOut[c][l].valid & settled()
  ==>
  var dbid : Entry;
  begin
    assert cache[c][l].pull "stash data without a pull";
    dbid := stashOut[c][l].dbid;
    cache[c][l].pull  := false;
    cache[c][l].state := EXCLUSIVE;
    cache[c][l].fresh := stashOut[c][l].fresh;
    undefine stashOut[c][l];
    stashOut[c][l].valid := false;
    homeCompAck(dbid);
  end;

end;

-- a grant that finds its request retried resends it at once
ruleset c : Cluster; k : Class do
  rule "receive PCrdGrant"
    grantOut[c][k] > 0 & settled()
  ==>
  var sent : boolean;
  begin
    grantOut[c][k] := 0;
    sent := false;
    for l : Line do
      if !sent & cache[c][l].pending & cache[c][l].phase = RETRIED
       & classOf(cache[c][l].req) = k then
        resend(c, l);
        sent := true;
      end;
    end;
    if !sent then
      credit[c][k] := 1;
    end;
  end;
end;

-- snoops, answered whatever the cluster has outstanding
ruleset e : Entry; c : Cluster do
  rule "receive snoop"
    snpOut[e][c] != NO_SNOOP & settled()
  ==>
  var l : Line; kind : Snoop; decline : boolean; wb : boolean; fresh : boolean;
  begin
    assert entry[e].state = BUSY "snoop from a free entry";
    l    := entry[e].line;
    kind := snpOut[e][c];
    snpOut[e][c] := NO_SNOOP;
    wb   := cache[c][l].pending & cache[c][l].req = WRITE_BACK;

    switch kind
    case SNP_SHARED, SNP_UNIQUE:
      switch cache[c][l].state
      case MODIFIED:
        -- a write-back in flight gives its data here and cancels later
        fresh := cache[c][l].fresh;
        if wb | kind = SNP_UNIQUE then
          cache[c][l].state := INVALID;
          undefine cache[c][l].fresh;
          if wb then
            cache[c][l].cancelled := true;
          end;
          homeSnoopResponse(e, c, RESP_DATA_I, fresh);
        else
          cache[c][l].state := SHARED;
          homeSnoopResponse(e, c, RESP_DATA_S, fresh);
        end;
      case EXCLUSIVE, SHARED:
        if kind = SNP_UNIQUE then
          cache[c][l].state := INVALID;
          undefine cache[c][l].fresh;
          homeSnoopResponse(e, c, RESP_I, false);
        else
          cache[c][l].state := SHARED;
          homeSnoopResponse(e, c, RESP_S, false);
        end;
      case INVALID:
        homeSnoopResponse(e, c, RESP_I, false);
      end;
    case SNP_STASH:
      assert cache[c][l].state = INVALID "stash target holds the line";
      assert !cache[c][l].pull "second stash pull";
      if OLD_STASH_DECLINE then
        decline := cache[c][l].pending
                 & (cache[c][l].req = WRITE_BACK | cache[c][l].req = EVICT);
      else
        decline := cache[c][l].pending;
      end;
      if decline then
        homeSnoopResponse(e, c, RESP_I, false);
      else
        cache[c][l].pull := true;
        homeSnoopResponse(e, c, RESP_PULL, false);
      end;
    end;
  end;
end;

--------------------------------------------------------------------------------
-- I/O agent
--------------------------------------------------------------------------------

procedure ioIssue(op : Opcode; l : Line; en : Enables);
begin
  io.phase           := IO_SENT;
  io.op              := op;
  io.line            := l;
  io.enables         := en;
  ioReqIn.valid      := true;
  ioReqIn.allowRetry := true;
  budget := budget - 1;
end;

ruleset l : Line do
  rule "io sends WriteUnique full"
    io.phase = IO_IDLE & budget > 0 & settled()
  ==>
  begin
    ioIssue(WRITE_UNIQUE, l, FULL);
  end;

  rule "io sends WriteUnique partial"
    io.phase = IO_IDLE & budget > 0 & settled()
  ==>
  begin
    ioIssue(WRITE_UNIQUE, l, PARTIAL);
  end;

  ruleset t : Cluster do
    rule "io sends StashWrite"
      io.phase = IO_IDLE & budget > 0 & settled()
    ==>
    begin
      ioIssue(STASH_WRITE, l, FULL);
      io.target := t;
    end;
  end;
end;

rule "io receives PCrdGrant"
  ioGrantOut > 0 & settled()
==>
begin
  ioGrantOut := 0;
  if io.phase = IO_RETRIED then
    io.phase           := IO_SENT;
    ioReqIn.valid      := true;
    ioReqIn.allowRetry := false;
  else
    io.credit := 1;
  end;
end;

rule "io receives response"
  ioRspOut.kind != NO_IO_RSP & settled()
==>
var kind : IoResponse; dbid : Entry;
begin
  kind := ioRspOut.kind;
  if kind = IO_DBID then
    dbid := ioRspOut.dbid;
  end;
  undefine ioRspOut;
  ioRspOut.kind := NO_IO_RSP;
  switch kind
  case IO_RETRY_ACK:
    assert io.phase = IO_SENT "unexpected RetryAck at the I/O agent";
    if io.credit > 0 then
      io.credit          := 0;
      ioReqIn.valid      := true;
      ioReqIn.allowRetry := false;
    else
      io.phase := IO_RETRIED;
    end;
  case IO_DBID:
    assert io.phase = IO_SENT "unexpected DBIDResp";
    io.phase := IO_WRITING;
    homeData(dbid, false, false);
  case IO_COMP:
    assert io.phase = IO_WRITING "unexpected Comp at the I/O agent";
    undefine io.op;
    undefine io.line;
    undefine io.enables;
    undefine io.target;
    io.phase := IO_IDLE;
  end;
end;

--------------------------------------------------------------------------------
-- Home: ingress, Retry and PCrdGrant
--------------------------------------------------------------------------------

-- an eviction request or a resend still queued, which the old rule answered
-- a failing head for
function urgentQueued() : boolean;
begin
  return (ioReqIn.valid & !ioReqIn.allowRetry)
       | exists c : Cluster do
           exists l : Line do
             reqIn[c][l].valid
             & (!reqIn[c][l].allowRetry | classOf(cache[c][l].req) = EVICTION)
           end
         end;
end;

procedure loadHead(k : Lane; allowRetry : boolean; cls : Class);
begin
  lane[k].valid      := true;
  lane[k].allowRetry := allowRetry;
  lane[k].cls        := cls;
  lane[k].own        := 0;
  if OLD_SHARED_WAIT then
    lane[k].wait := carried;
  else
    lane[k].wait := 0;
  end;
end;

procedure clearHead(k : Lane);
begin
  undefine lane[k];
  lane[k].valid := false;
end;

-- One decision of a lane head: allocation, RetryAck, or one failed cycle
procedure decideHead(k : Lane);
var t : Entry; found : boolean; c : Cluster; l : Line; cls : Class;
begin
  cls := lane[k].cls;
  found := false;
  if lane[k].allowRetry then
    if !passWaiting() then
      findFree(cls, found, t);
    end;
    if found then
      if OLD_SHARED_WAIT then
        carried := 0;
      end;
    elsif lane[k].wait = RETRY_WAIT | passWaiting()
        | (OLD_ANSWER_BEHIND & urgentQueued()) then
      assert lane[k].own = RETRY_WAIT | passWaiting()
             "RetryAck before the head's own wait ran out";
      if OLD_SHARED_WAIT then
        carried := lane[k].wait;
      end;
      if lane[k].fromIo then
        assert ioRspOut.kind = NO_IO_RSP "I/O response slot busy";
        ioRspOut.kind := IO_RETRY_ACK;
        undefine ioRspOut.dbid;
        ioOwed := ioOwed + 1;
      else
        c := lane[k].src;
        l := lane[k].line;
        assert rspOut[c][l].kind = NO_RSP "response slot busy";
        rspOut[c][l].kind := RETRY_ACK;
        owed[c][cls] := owed[c][cls] + 1;
      end;
      clearHead(k);
    else
      if lane[k].own < RETRY_WAIT then
        lane[k].own := lane[k].own + 1;
      end;
      if lane[k].wait < RETRY_WAIT then
        lane[k].wait := lane[k].wait + 1;
      end;
    end;
  elsif lane[k].fromIo then
    findHeldIo(found, t);
    assert found "I/O resend without a held tracker";
  else
    findHeld(lane[k].src, cls, found, t);
    assert found "resend without a held tracker";
  end;
  if found then
    if lane[k].fromIo then
      clearHead(k);
      allocateIo(t);
    else
      c := lane[k].src;
      l := lane[k].line;
      clearHead(k);
      allocateCluster(t, c, l);
    end;
  end;
end;

-- A request is decided in the step in which it reaches its lane head, and
-- a head that waits is decided again in steps of its own.
ruleset c : Cluster; l : Line do
  rule "request reaches its lane head"
    reqIn[c][l].valid & settled()
    & !lane[laneOf(reqIn[c][l].allowRetry, classOf(cache[c][l].req))].valid
  ==>
  var cls : Class; k : Lane;
  begin
    cls := classOf(cache[c][l].req);
    k   := laneOf(reqIn[c][l].allowRetry, cls);
    loadHead(k, reqIn[c][l].allowRetry, cls);
    lane[k].fromIo := false;
    lane[k].src    := c;
    lane[k].line   := l;
    undefine reqIn[c][l];
    reqIn[c][l].valid := false;
    decideHead(k);
  end;
end;

rule "I/O request reaches its lane head"
  ioReqIn.valid & settled() & !lane[laneOf(ioReqIn.allowRetry, NORMAL)].valid
==>
var k : Lane;
begin
  k := laneOf(ioReqIn.allowRetry, NORMAL);
  loadHead(k, ioReqIn.allowRetry, NORMAL);
  lane[k].fromIo := true;
  undefine ioReqIn;
  ioReqIn.valid := false;
  decideHead(k);
end;

ruleset k : Lane do
  rule "waiting lane head decided"
    lane[k].valid & settled()
  ==>
  begin
    decideHead(k);
  end;
end;

-- A freed tracker goes to a waiting BI-overflow pass, then to an owed
-- grant, in the cycle it frees. No other rule runs in between.
ruleset t : Entry do
  ruleset w : Entry do
    rule "freed tracker held for BI pass"
      entry[t].state = DECIDE & unserved(w)
    ==>
    begin
      entry[t].state   := HELD;
      entry[t].heldBi  := true;
      entry[t].heldFor := w;
    end;
  end;

  ruleset c : Cluster; k : Class do
    rule "freed tracker held for PCrdGrant"
      entry[t].state = DECIDE & owed[c][k] > 0 & serves(t, k)
      & !passWaiting()
    ==>
    begin
      entry[t].state   := HELD;
      entry[t].heldBi  := false;
      entry[t].heldIo  := false;
      entry[t].heldCl  := c;
      entry[t].heldCls := k;
      owed[c][k]       := owed[c][k] - 1;
      grantOut[c][k]   := grantOut[c][k] + 1;
    end;
  end;

  rule "freed tracker held for I/O PCrdGrant"
    entry[t].state = DECIDE & ioOwed > 0 & serves(t, NORMAL)
    & !passWaiting()
  ==>
  begin
    entry[t].state   := HELD;
    entry[t].heldBi  := false;
    entry[t].heldIo  := true;
    entry[t].heldCls := NORMAL;
    ioOwed           := ioOwed - 1;
    ioGrantOut       := ioGrantOut + 1;
  end;

  rule "freed tracker returns to the pool"
    entry[t].state = DECIDE & !anyUnserved() & (!grantable(t) | passWaiting())
  ==>
  begin
    entry[t].state := FREE;
  end;
end;

--------------------------------------------------------------------------------
-- Home: transactions
--------------------------------------------------------------------------------

ruleset e : Entry do

  rule "pass"
    isHead(e) & !entry[e].bi
    & (entry[e].phase = WAIT
       | (entry[e].phase = WAIT_BI & biAvailable(e)))
    & (!needsData(e) | entry[e].hasData) & settled()
  ==>
  begin
    doPass(e);
  end;

end;

--------------------------------------------------------------------------------
-- Quiescence
--------------------------------------------------------------------------------

function quiescent() : boolean;
begin
  return io.phase = IO_IDLE
       & (forall c : Cluster do
            forall l : Line do !cache[c][l].pending & !cache[c][l].pull end
          end)
       & (forall e : Entry do entry[e].state = FREE end);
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

invariant "single writer"
  forall l : Line do
    forall c : Cluster do
      (cache[c][l].state = EXCLUSIVE | cache[c][l].state = MODIFIED)
      -> forall d : Cluster do d = c | cache[d][l].state = INVALID end
    end
  end;

-- every cluster copy and every read return equals the golden value
invariant "data value"
  forall l : Line do
    forall c : Cluster do
      (cache[c][l].state != INVALID -> cache[c][l].fresh)
      & (rspOut[c][l].kind = COMP_DATA -> rspOut[c][l].fresh)
      & (stashOut[c][l].valid -> stashOut[c][l].fresh)
    end
  end;

-- the LLC or memory copy equals the golden value once the line is quiet
invariant "memory value"
  forall l : Line do
    ((forall c : Cluster do cache[c][l].state != MODIFIED end)
     & (forall e : Entry do !(entry[e].state = BUSY & entry[e].line = l) end))
    -> llc[l]
  end;

-- A holder that a pass has already removed is covered by the snoop that
-- the same pass sent it.
invariant "presence covers holders"
  forall l : Line do
    forall c : Cluster do
      cache[c][l].state != INVALID
      -> ((sf.valid & sf.line = l & sf.present[c])
          | exists e : Entry do
              entry[e].state = BUSY & entry[e].line = l
              & ((entry[e].bi & entry[e].present[c]) | entry[e].waiting[c])
            end)
    end
  end;

-- only the head of a chain has done its pass and not retired
invariant "one active transaction per line"
  forall e : Entry do
    (entry[e].state = BUSY & entry[e].phase != WAIT & entry[e].phase != WAIT_BI)
    -> isHead(e)
  end;

liveness "every request completes"
  !PROGRESS | quiescent();

-- a resend never waits behind a new normal request
invariant "resend waits behind a new request"
  ((exists c : Cluster do
      exists l : Line do reqIn[c][l].valid & !reqIn[c][l].allowRetry end
    end)
   | (ioReqIn.valid & !ioReqIn.allowRetry))
  -> !(lane[laneOf(false, NORMAL)].valid & lane[laneOf(false, NORMAL)].allowRetry
       & lane[laneOf(false, NORMAL)].cls = NORMAL);
