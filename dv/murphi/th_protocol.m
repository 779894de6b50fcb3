-- =============================================================================
-- th_protocol.m : message-level coherence model of the slice
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  NUM_CLUSTERS      : 2;
  NUM_LINES         : 2;
  NUM_TRACKERS      : 3;
  INTERNAL_TRACKERS : 1;
  NUM_VALUES        : 2;
  MAX_REQUESTS      : 2;
  TARGET_LINE       : 0;
  TARGET_READ_ALLOC : false;
  CLEAN_COPYBACKS   : false;
  READ_UNIQUES      : true;
  CLEAN_UNIQUES     : false;
  WRITE_UNIQUES     : false;

  -- age of the last serialized write
  LATEST            : 0;

-- =============================================================================
-- Types
-- =============================================================================

type
  Cluster : scalarset(NUM_CLUSTERS);
  Line    : 0..NUM_LINES - 1;
  Tracker : scalarset(NUM_TRACKERS);

  -- A value counts the writes to its line since it was written, up to
  -- NUM_VALUES - 1, so LATEST is always the last serialized write. NUM_VALUES
  -- itself stands for bytes left by a previous occupant of an SLC way.
  Value   : 0..NUM_VALUES;
  Depth   : 0..NUM_TRACKERS;
  Count   : 0..NUM_LINES;

  CacheState : enum { I, SC, SD, UC, UD };

  Opcode : enum { NoOp, ReadShared, ReadUnique, CleanUnique, WriteUniqueFull,
                  WriteBackFull, WriteCleanFull, WriteEvictFull, Victim };

  MsgType : enum {
    Req,                                        -- cluster to home
    RetryAck, PCrdGrant, Comp, CompDBIDResp,    -- home to cluster
    CompData,                                   -- home or owner to requester
    SnpSharedFwd, SnpUniqueFwd, SnpCleanInvalid, SnpMakeInvalid,
    SnpResp, SnpRespFwded, SnpRespData, CompAck,
    NonCopyBackWrData, CopyBackWrData           -- cluster to home
  };

  Message : record
    valid   : boolean;
    kind    : MsgType;
    op      : Opcode;
    cluster : Cluster;      -- source of a cluster message, target otherwise
    peer    : Cluster;      -- requester named in a forwarding snoop
    addr    : Line;
    txn     : Tracker;
    state   : CacheState;
    data    : Value;
    retry   : boolean;      -- AllowRetry
  end;

  CacheLine : record
    state   : CacheState;
    data    : Value;
    pending : Opcode;
    retried : boolean;
  end;

  SfEntry : record
    valid    : boolean;
    tag      : Line;
    presence : array [Cluster] of boolean;
    has_own  : boolean;
    owner    : Cluster;
  end;

  SlcEntry : record
    valid : boolean;
    tag   : Line;
    dirty : boolean;
    data  : Value;
  end;

  WbEntry : record
    valid : boolean;
    addr  : Line;
    data  : Value;
  end;

  TrackerState : enum { TFree, TReserved, TBusy };

  TrackerEntry : record
    state     : TrackerState;
    op        : Opcode;
    cluster   : Cluster;
    addr      : Line;
    linked    : boolean;                     -- holds a hazard entry
    running   : boolean;                     -- pass done, plan in progress
    snoop     : array [Cluster] of boolean;  -- snoop response outstanding
    has_own   : boolean;                     -- owner seen at the pass
    owner     : Cluster;
    forward   : boolean;                     -- forwarding snoop outstanding
    serve     : boolean;                     -- response from the home still due
    grant     : CacheState;
    want_data : boolean;
    want_ack  : boolean;
    slc_held  : boolean;
    slc_new   : boolean;
    expect_cb : boolean;
  end;

  Chain : record
    entry : array [Depth] of Tracker;
    count : Depth;
    wb    : boolean;                         -- write-back entry heads the chain
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  cache   : array [Cluster] of array [Line] of CacheLine;
  credits : array [Cluster] of Count;
  retries : array [Cluster] of Count;
  req_ch  : array [Cluster] of array [Line] of Message;
  rsp_ch  : array [Cluster] of array [Line] of Message;
  grant_ch: array [Cluster] of Count;
  snp_ch  : array [Tracker] of array [Cluster] of Message;
  trk     : array [Tracker] of TrackerEntry;
  chain   : array [Line] of Chain;
  sf_rec  : array [Line] of boolean;
  slc_rec : array [Line] of boolean;
  sf      : SfEntry;
  slc     : SlcEntry;
  wb      : WbEntry;
  mem     : array [Line] of Value;
  stopped : boolean;

-- =============================================================================
-- Helpers
-- =============================================================================

-- outstanding requests across the clusters, enough to fill the ingress
-- trackers and have one more retried
function Requests() : 0..NUM_CLUSTERS * NUM_LINES;
var n : 0..NUM_CLUSTERS * NUM_LINES;
begin
  n := 0;
  for c : Cluster do
    for a : Line do
      if cache[c][a].pending != NoOp then n := n + 1; end;
    end;
  end;
  return n;
end;

function Older(v : Value) : Value;
begin
  if v < NUM_VALUES - 1 then return v + 1; else return v; end;
end;

-- a write ages every copy of its line, including copies in flight
procedure Serialize(a : Line);
begin
  for c : Cluster do
    if cache[c][a].state != I then cache[c][a].data := Older(cache[c][a].data); end;
    if rsp_ch[c][a].valid & rsp_ch[c][a].kind = CompData then
      rsp_ch[c][a].data := Older(rsp_ch[c][a].data);
    end;
  end;
  if slc.valid & slc.tag = a then slc.data := Older(slc.data); end;
  if wb.valid & wb.addr = a then wb.data := Older(wb.data); end;
  if !isundefined(mem[a]) then mem[a] := Older(mem[a]); end;
end;

function IsDirty(s : CacheState) : boolean;
begin
  return s = UD | s = SD;
end;

function Listed(c : Cluster; a : Line) : boolean;
begin
  return sf.valid & sf.tag = a & sf.presence[c];
end;

function HomeValue(a : Line) : Value;
begin
  if slc.valid & slc.tag = a then return slc.data; else return mem[a]; end;
end;

function Owner(t : Tracker) : boolean;
begin
  return chain[trk[t].addr].count > 0 & chain[trk[t].addr].entry[0] = t
         & !chain[trk[t].addr].wb;
end;

function NoSnoops(t : Tracker) : boolean;
begin
  return forall c : Cluster do !trk[t].snoop[c] end;
end;

function IngressUsed() : Depth;
var n : Depth;
begin
  n := 0;
  for t : Tracker do
    if trk[t].state = TReserved | (trk[t].state = TBusy & trk[t].op != Victim) then
      n := n + 1;
    end;
  end;
  return n;
end;

function AnyRetry() : boolean;
begin
  return exists c : Cluster do retries[c] > 0 end;
end;

function AnyFree() : boolean;
begin
  return exists t : Tracker do trk[t].state = TFree end;
end;

-- the single SF way is locked for line a when another line's chain records it
function SfLocked(a : Line) : boolean;
begin
  return exists x : Line do sf_rec[x] & x != a end;
end;

function SlcLocked(a : Line) : boolean;
begin
  return exists x : Line do slc_rec[x] & x != a end;
end;

function NeedsSf(op : Opcode) : boolean;
begin
  return op = ReadShared | op = ReadUnique | op = CleanUnique;
end;

function IsCopyBack(op : Opcode) : boolean;
begin
  return op = WriteBackFull | op = WriteCleanFull | op = WriteEvictFull;
end;

function OthersPresent(c : Cluster; a : Line) : boolean;
begin
  return sf.valid & sf.tag = a & exists d : Cluster do d != c & sf.presence[d] end;
end;

function HasDct(c : Cluster; a : Line) : boolean;
begin
  return sf.valid & sf.tag = a & sf.has_own & sf.owner != c;
end;

-- read served at the pass, so it may allocate in the SLC
function ServedAtPass(op : Opcode; c : Cluster; a : Line) : boolean;
begin
  if op = ReadShared then return !HasDct(c, a); end;
  if op = ReadUnique then return !HasDct(c, a) & !OthersPresent(c, a); end;
  return false;
end;

function WillAllocate(op : Opcode; c : Cluster; a : Line; alloc : boolean) : boolean;
begin
  if slc.valid & slc.tag = a then return false; end;
  if SlcLocked(a) then return false; end;
  if IsCopyBack(op) then return Listed(c, a); end;
  return alloc & (a != TARGET_LINE | TARGET_READ_ALLOC);
end;

function InFlight() : boolean;
begin
  return exists c : Cluster do
           grant_ch[c] > 0
           | exists a : Line do req_ch[c][a].valid | rsp_ch[c][a].valid end
         end
         | exists t : Tracker do
             exists c : Cluster do snp_ch[t][c].valid end
           end;
end;

function Quiet() : boolean;
begin
  return !wb.valid
         & forall t : Tracker do trk[t].state != TBusy end
         & forall c : Cluster do forall a : Line do cache[c][a].pending = NoOp end end
         & !InFlight();
end;

-- =============================================================================
-- Home tables
-- =============================================================================

procedure Enqueue(t : Tracker; a : Line);
begin
  chain[a].entry[chain[a].count] := t;
  chain[a].count := chain[a].count + 1;
end;

procedure Dequeue(t : Tracker);
var a : Line;
begin
  a := trk[t].addr;
  if !Owner(t) then error "tracker frees without owning its line"; end;
  for i : Depth do
    if i < chain[a].count - 1 then
      chain[a].entry[i] := chain[a].entry[i + 1];
    end;
  end;
  chain[a].count := chain[a].count - 1;
  undefine chain[a].entry[chain[a].count];

  -- way records live as long as the chain
  if chain[a].count = 0 & !chain[a].wb then
    sf_rec[a]  := false;
    slc_rec[a] := false;
  end;
end;

procedure ClearSf();
begin
  undefine sf;
  sf.valid := false;
end;

procedure ClearTracker(t : Tracker);
begin
  undefine trk[t];
  trk[t].state := TFree;
end;

procedure StartPlan(t : Tracker);
begin
  trk[t].running   := true;
  trk[t].has_own   := false;
  trk[t].forward   := false;
  trk[t].serve     := false;
  trk[t].want_data := false;
  trk[t].want_ack  := false;
  trk[t].slc_held  := false;
  trk[t].slc_new   := false;
  trk[t].expect_cb := false;
  for c : Cluster do trk[t].snoop[c] := false; end;
end;

-- a write of snooped or copied-back data goes to the plan's SLC way or to memory
procedure WriteHome(t : Tracker; v : Value);
var a : Line;
begin
  a := trk[t].addr;
  if trk[t].slc_held then
    if !(slc.valid & slc.tag = a) then
      error "plan writes an SLC way that no longer holds its line";
    end;
    slc.data := v;
  else
    mem[a] := v;
  end;
end;

-- Fields that no later step of the plan reads are left undefined, so that
-- states differing only in them are one state. The owner and the SLC way
-- matter while snoop answers may arrive, the grant while a CompData may
-- still be sent, and the new-way flag until copy-back data arrives.
procedure IdleFields(t : Tracker);
var op : Opcode;
begin
  op := trk[t].op;

  -- SnpMakeInvalid is answered without data, so a WriteUniqueFull never
  -- reads the owner
  if NoSnoops(t) | op = WriteUniqueFull then
    undefine trk[t].has_own;
    undefine trk[t].owner;
  end;
  if NoSnoops(t) & op != WriteUniqueFull & !IsCopyBack(op) then
    undefine trk[t].slc_held;
  end;
  if !trk[t].serve & !trk[t].forward then undefine trk[t].grant; end;
  if !IsCopyBack(op) | !trk[t].want_data then undefine trk[t].slc_new; end;
  if !trk[t].want_ack & !trk[t].serve & !(trk[t].expect_cb & trk[t].want_data) then
    undefine trk[t].cluster;
  end;
end;

-- Memory behind a dirty SLC way is left undefined unless a new way still
-- awaits its fill from memory. The way is written back through the
-- write-back entry before its line is read again.
procedure IdleMemory();
begin
  if slc.valid & slc.dirty
     & !exists t : Tracker do
          trk[t].state = TBusy & trk[t].running & trk[t].addr = slc.tag
          & IsCopyBack(trk[t].op) & trk[t].want_data & trk[t].slc_new
        end
  then
    undefine mem[slc.tag];
  end;
end;

-- SLC allocation for line a, dirty victims go to the write-back entry
procedure SlcAllocate(t : Tracker; a : Line; dirty : boolean);
begin
  if slc.valid & slc.dirty then
    if wb.valid then error "write-back entry taken twice"; end;
    wb.valid := true;
    wb.addr  := slc.tag;
    wb.data  := slc.data;
    if chain[slc.tag].count != 0 then error "SLC victim line is in use"; end;
    chain[slc.tag].wb := true;
  end;
  slc.valid := true;
  slc.tag   := a;
  slc.dirty := dirty;
  slc.data  := NUM_VALUES;
  slc_rec[a] := true;
  trk[t].slc_held := true;
  trk[t].slc_new  := true;
end;

procedure StartVictim(u : Tracker; b : Line);
begin
  if chain[b].count != 0 then error "SF victim line is in use"; end;
  undefine trk[u];
  trk[u].state   := TBusy;
  trk[u].op      := Victim;
  trk[u].addr    := b;
  trk[u].linked  := true;
  trk[u].running := false;
  trk[u].forward   := false;
  trk[u].serve     := false;
  trk[u].want_data := false;
  trk[u].want_ack  := false;
  trk[u].slc_new   := false;
  trk[u].expect_cb := false;
  trk[u].has_own := sf.has_own;
  if sf.has_own then trk[u].owner := sf.owner; end;
  for c : Cluster do trk[u].snoop[c] := sf.presence[c]; end;

  -- The victim keeps the line's SLC way, whose tag is set dirty now because
  -- the tags are not revisited when the snooped dirty data arrives.
  trk[u].slc_held := slc.valid & slc.tag = b;
  if trk[u].slc_held then
    slc_rec[b] := true;
    slc.dirty  := true;
  end;

  -- a pending write-back of the victim line goes first
  Enqueue(u, b);
end;

-- =============================================================================
-- Home receive
-- =============================================================================

-- The fallback or deferred response leaves as the last snoop answer arrives.
-- The line is locked, so its home value cannot change in between.
procedure Respond(t : Tracker);
var m : Message; c : Cluster; a : Line;
begin
  c := trk[t].cluster;
  a := trk[t].addr;
  undefine m;
  m.valid   := true;
  m.cluster := c;
  m.addr    := a;
  m.txn     := t;
  if trk[t].op = CleanUnique then
    m.kind := Comp;
  else
    m.kind  := CompData;
    m.state := trk[t].grant;
    m.data  := HomeValue(a);
  end;
  if rsp_ch[c][a].valid then error "response channel overrun"; end;
  rsp_ch[c][a] := m;
  trk[t].serve := false;
end;

-- a tracker frees once its plan has nothing left to wait for
procedure TryComplete(t : Tracker);
var a : Line;
begin
  if trk[t].running & !trk[t].serve & !trk[t].forward & NoSnoops(t)
     & !trk[t].want_data & !trk[t].want_ack then
    a := trk[t].addr;

    -- WriteUniqueFull is serialized here, after every snoop has completed
    if trk[t].op = WriteUniqueFull then
      Serialize(a);
      WriteHome(t, LATEST);
    end;

    Dequeue(t);
    ClearTracker(t);
  end;
end;

procedure HomeReceive(m : Message);
var t : Tracker; d : Cluster; a : Line;
begin
    t := m.txn;
    d := m.cluster;
    a := m.addr;
    if trk[t].state != TBusy | !trk[t].running | trk[t].addr != a then
      error "message for an idle tracker";
    end;

    switch m.kind
    case SnpResp:
      if !trk[t].snoop[d] then error "unexpected SnpResp"; end;
      trk[t].snoop[d] := false;
      if trk[t].forward & trk[t].owner = d then
        trk[t].forward := false;
        trk[t].serve   := true;
      end;

    case SnpRespFwded:
      if !trk[t].snoop[d] | !trk[t].forward | trk[t].owner != d then
        error "unexpected SnpRespFwded";
      end;
      trk[t].snoop[d] := false;
      trk[t].forward  := false;

    case SnpRespData:
      if !trk[t].snoop[d] then error "unexpected SnpRespData"; end;
      if !(trk[t].has_own & trk[t].owner = d) then
        error "dirty snoop data from a cluster the SF did not name owner";
      end;
      trk[t].snoop[d] := false;
      WriteHome(t, m.data);
      if trk[t].forward then
        trk[t].forward := false;
        trk[t].serve   := true;
      end;

    case CompAck:
      if !trk[t].want_ack | trk[t].cluster != d then error "unexpected CompAck"; end;
      trk[t].want_ack := false;

    case NonCopyBackWrData:
      if !trk[t].want_data | trk[t].op != WriteUniqueFull then error "unexpected write data"; end;
      trk[t].want_data := false;

    case CopyBackWrData:
      if !trk[t].want_data | !IsCopyBack(trk[t].op) then error "unexpected copy-back data"; end;
      trk[t].want_data := false;
      if !trk[t].expect_cb then
        if m.state != I then error "copy-back data from an unlisted cluster is lost"; end;
      elsif IsDirty(m.state) then
        WriteHome(t, m.data);
      elsif m.state != I then
        if trk[t].slc_new then WriteHome(t, m.data); end;
      else
        -- Data with state I carries no bytes, so a new way is filled from memory.
        if trk[t].slc_new then WriteHome(t, mem[a]); end;
      end;

    endswitch;
    if trk[t].serve & NoSnoops(t) then Respond(t); end;
    IdleFields(t);
    TryComplete(t);
    IdleMemory();
  end;

-- =============================================================================
-- Network
-- =============================================================================

-- Each channel holds one message per source, target and transaction, which is
-- all the protocol ever has in flight there. Messages to the home take effect
-- as they are sent, because only their own tracker can observe them.
procedure Post(m : Message);
begin
  switch m.kind
  case Req:
    if req_ch[m.cluster][m.addr].valid then error "request channel overrun"; end;
    req_ch[m.cluster][m.addr] := m;
  case RetryAck, Comp, CompDBIDResp, CompData:
    if rsp_ch[m.cluster][m.addr].valid then error "response channel overrun"; end;
    rsp_ch[m.cluster][m.addr] := m;
  case SnpSharedFwd, SnpUniqueFwd, SnpCleanInvalid, SnpMakeInvalid:
    if snp_ch[m.txn][m.cluster].valid then error "snoop channel overrun"; end;
    snp_ch[m.txn][m.cluster] := m;
  case SnpResp, SnpRespFwded, SnpRespData, CompAck, NonCopyBackWrData, CopyBackWrData:
    HomeReceive(m);
  else
    error "message without a channel";
  endswitch;
end;

procedure Send(kind : MsgType; c : Cluster; a : Line);
var m : Message;
begin
  undefine m;
  m.valid   := true;
  m.kind    := kind;
  m.cluster := c;
  m.addr    := a;
  Post(m);
end;

procedure SendTxn(kind : MsgType; c : Cluster; a : Line; t : Tracker);
var m : Message;
begin
  undefine m;
  m.valid   := true;
  m.kind    := kind;
  m.cluster := c;
  m.addr    := a;
  m.txn     := t;
  Post(m);
end;

procedure SendData(kind : MsgType; c : Cluster; a : Line; t : Tracker;
                   st : CacheState; v : Value);
var m : Message;
begin
  undefine m;
  m.valid   := true;
  m.kind    := kind;
  m.cluster := c;
  m.addr    := a;
  m.txn     := t;
  m.state   := st;
  if st != I | kind = SnpRespData then m.data := v; end;
  Post(m);
end;

procedure SendSnoop(kind : MsgType; c : Cluster; a : Line; t : Tracker;
                    fwd : boolean; p : Cluster);
var m : Message;
begin
  undefine m;
  m.valid   := true;
  m.kind    := kind;
  m.cluster := c;
  m.addr    := a;
  m.txn     := t;
  if fwd then m.peer := p; end;
  Post(m);
end;

procedure SendReq(op : Opcode; c : Cluster; a : Line; retry : boolean);
var m : Message;
begin
  undefine m;
  m.valid   := true;
  m.kind    := Req;
  m.op      := op;
  m.cluster := c;
  m.addr    := a;
  m.retry   := retry;
  Post(m);
end;

-- =============================================================================
-- Main pipeline pass
-- =============================================================================

procedure SnoopVictim(t : Tracker);
begin
  trk[t].running := true;
  for d : Cluster do
    if trk[t].snoop[d] then
      SendSnoop(SnpCleanInvalid, d, trk[t].addr, t, false, d);
    end;
  end;
  IdleFields(t);
  TryComplete(t);
end;

procedure Pass(t : Tracker; u : Tracker; alloc : boolean);
var
  c      : Cluster;
  a      : Line;
  op     : Opcode;
  sf_hit : boolean;
  o      : Cluster;
  v      : Value;
begin
  c  := trk[t].cluster;
  a  := trk[t].addr;
  op := trk[t].op;
  StartPlan(t);
  sf_hit := sf.valid & sf.tag = a;

  -- SLC hit or allocation
  if slc.valid & slc.tag = a then
    slc_rec[a] := true;
    trk[t].slc_held := true;
  elsif WillAllocate(op, c, a, alloc) then
    SlcAllocate(t, a, op = WriteBackFull | op = WriteCleanFull);
  end;

  -- SF allocation, valid victim handed to an internal tracker
  if NeedsSf(op) & !sf_hit then
    -- The victim snoops at once unless the write-back entry holds its line.
    -- Sending later only delays messages that are delivered in any order.
    if sf.valid then
      StartVictim(u, sf.tag);
      if Owner(u) then SnoopVictim(u); end;
    end;
    ClearSf();
    sf.valid   := true;
    sf.tag     := a;
    sf.has_own := false;
    for d : Cluster do sf.presence[d] := false; end;
  end;
  if sf.valid & sf.tag = a then sf_rec[a] := true; end;

  -- owner seen by the plan
  if sf.valid & sf.tag = a & sf.has_own then
    trk[t].has_own := true;
    trk[t].owner   := sf.owner;
  end;

  switch op
  case ReadShared:
    if HasDct(c, a) then
      o := sf.owner;
      SendSnoop(SnpSharedFwd, o, a, t, true, c);
      trk[t].snoop[o] := true;
      trk[t].forward  := true;
      trk[t].grant    := SC;
      sf.presence[c]  := true;
      if trk[t].slc_held then slc.dirty := true; end;
    else
      if sf.has_own then sf.has_own := false; undefine sf.owner; end;
      if OthersPresent(c, a) then
        trk[t].grant := SC;
      else
        trk[t].grant := UC;
        sf.has_own := true;
        sf.owner   := c;
      end;
      sf.presence[c] := true;
      if trk[t].slc_new then slc.data := mem[a]; end;
      SendData(CompData, c, a, t, trk[t].grant, HomeValue(a));
    end;
    trk[t].want_ack := true;

  case ReadUnique, CleanUnique:
    trk[t].grant := UC;
    if op = ReadUnique & HasDct(c, a) then
      o := sf.owner;
      SendSnoop(SnpUniqueFwd, o, a, t, true, c);
      trk[t].snoop[o] := true;
      trk[t].forward  := true;
    end;
    for d : Cluster do
      if d != c & sf.presence[d] & !trk[t].snoop[d] then
        SendSnoop(SnpCleanInvalid, d, a, t, false, c);
        trk[t].snoop[d] := true;
      end;
    end;
    if trk[t].slc_held & trk[t].has_own & trk[t].owner != c then slc.dirty := true; end;
    for d : Cluster do sf.presence[d] := (d = c); end;
    sf.has_own := true;
    sf.owner   := c;
    if trk[t].slc_new then slc.data := mem[a]; end;
    if !trk[t].forward then
      if NoSnoops(t) then
        if op = ReadUnique then
          SendData(CompData, c, a, t, UC, HomeValue(a));
        else
          SendTxn(Comp, c, a, t);
        end;
      else
        trk[t].serve := true;
      end;
    end;
    trk[t].want_ack := true;

  case WriteUniqueFull:
    -- a clean SLC copy is dropped, a dirty one is written in place
    if trk[t].slc_held & !slc.dirty then
      undefine slc;
      slc.valid := false;
      trk[t].slc_held := false;
    end;
    if sf_hit then
      for d : Cluster do
        if d != c & sf.presence[d] then
          SendSnoop(SnpMakeInvalid, d, a, t, false, c);
          trk[t].snoop[d] := true;
        end;
      end;
      ClearSf();
    end;
    SendTxn(CompDBIDResp, c, a, t);
    trk[t].want_data := true;

  case WriteBackFull, WriteCleanFull, WriteEvictFull:
    trk[t].expect_cb := Listed(c, a);
    if trk[t].expect_cb & op != WriteEvictFull & trk[t].slc_held then
      slc.dirty := true;
    end;
    if trk[t].expect_cb & op != WriteCleanFull then
      sf.presence[c] := false;
      if sf.has_own & sf.owner = c then sf.has_own := false; undefine sf.owner; end;
      if forall d : Cluster do !sf.presence[d] end then ClearSf(); end;
    end;
    SendTxn(CompDBIDResp, c, a, t);
    trk[t].want_data := true;

  else
    error "pass for an unexpected opcode";
  endswitch;
  IdleFields(t);
  IdleMemory();
end;

-- resources a pass needs, it parks (stays queued) without them
function PassReady(t : Tracker; u : Tracker; alloc : boolean) : boolean;
var c : Cluster; a : Line; op : Opcode; sf_hit : boolean;
begin
  c  := trk[t].cluster;
  a  := trk[t].addr;
  op := trk[t].op;
  sf_hit := sf.valid & sf.tag = a;

  if alloc != (ServedAtPass(op, c, a) & WillAllocate(op, c, a, true)) then return false; end;
  if WillAllocate(op, c, a, alloc) & slc.valid & slc.dirty & wb.valid then return false; end;

  if NeedsSf(op) & !sf_hit then
    if SfLocked(a) then return false; end;
    if sf.valid then return trk[u].state = TFree; end;
  end;
  return u = t;
end;

-- =============================================================================
-- Start state
-- =============================================================================

startstate
begin
  for c : Cluster do
    for a : Line do
      undefine cache[c][a];
      cache[c][a].state   := I;
      cache[c][a].pending := NoOp;
      cache[c][a].retried := false;
    end;
    credits[c] := 0;
    retries[c] := 0;
  end;
  for c : Cluster do
    grant_ch[c] := 0;
    for a : Line do
      undefine req_ch[c][a];
      req_ch[c][a].valid := false;
      undefine rsp_ch[c][a];
      rsp_ch[c][a].valid := false;
    end;
  end;
  for t : Tracker do
    for c : Cluster do
      undefine snp_ch[t][c];
      snp_ch[t][c].valid := false;
    end;
  end;
  for t : Tracker do ClearTracker(t); end;
  for a : Line do
    undefine chain[a];
    chain[a].count := 0;
    chain[a].wb    := false;
    sf_rec[a]  := false;
    slc_rec[a] := false;
    mem[a]     := 0;
  end;
  ClearSf();
  undefine slc;
  slc.valid := false;
  undefine wb;
  wb.valid := false;
  stopped  := false;
end;

-- =============================================================================
-- Cluster caches
-- =============================================================================

-- Every request type goes to the target line. The other line carries only
-- ReadShared, and its copy is evicted silently as it arrives, which is enough
-- to take the target line's SF entry and SLC way as victims.

ruleset c : Cluster; a : Line do

  rule "issue ReadShared"
    !stopped & cache[c][a].pending = NoOp
    & Requests() < MAX_REQUESTS & cache[c][a].state = I
  ==>
  begin
    cache[c][a].pending := ReadShared;
    SendReq(ReadShared, c, a, true);
  end;

  rule "issue ReadUnique"
    !stopped & READ_UNIQUES & a = TARGET_LINE & cache[c][a].pending = NoOp
    & Requests() < MAX_REQUESTS & (cache[c][a].state = I | cache[c][a].state = SC)
  ==>
  begin
    cache[c][a].pending := ReadUnique;
    SendReq(ReadUnique, c, a, true);
  end;

  rule "issue CleanUnique"
    !stopped & CLEAN_UNIQUES & a = TARGET_LINE & cache[c][a].pending = NoOp
    & Requests() < MAX_REQUESTS & (cache[c][a].state = SC | cache[c][a].state = SD)
  ==>
  begin
    cache[c][a].pending := CleanUnique;
    SendReq(CleanUnique, c, a, true);
  end;

  rule "issue WriteUniqueFull"
    !stopped & WRITE_UNIQUES & a = TARGET_LINE & cache[c][a].pending = NoOp
    & Requests() < MAX_REQUESTS & cache[c][a].state = I
  ==>
  begin
    cache[c][a].pending := WriteUniqueFull;
    SendReq(WriteUniqueFull, c, a, true);
  end;

  rule "issue WriteBackFull"
    !stopped & a = TARGET_LINE & cache[c][a].pending = NoOp
    & Requests() < MAX_REQUESTS & IsDirty(cache[c][a].state)
  ==>
  begin
    cache[c][a].pending := WriteBackFull;
    SendReq(WriteBackFull, c, a, true);
  end;

  rule "issue WriteCleanFull"
    !stopped & CLEAN_COPYBACKS & a = TARGET_LINE & cache[c][a].pending = NoOp
    & Requests() < MAX_REQUESTS & IsDirty(cache[c][a].state)
  ==>
  begin
    cache[c][a].pending := WriteCleanFull;
    SendReq(WriteCleanFull, c, a, true);
  end;

  rule "issue WriteEvictFull"
    !stopped & CLEAN_COPYBACKS & a = TARGET_LINE & cache[c][a].pending = NoOp
    & Requests() < MAX_REQUESTS & cache[c][a].state = UC
  ==>
  begin
    cache[c][a].pending := WriteEvictFull;
    SendReq(WriteEvictFull, c, a, true);
  end;

  rule "silent eviction"
    !stopped & cache[c][a].pending = NoOp & (cache[c][a].state = SC | cache[c][a].state = UC)
  ==>
  begin
    cache[c][a].state := I;
    undefine cache[c][a].data;
  end;

  rule "store"
    !stopped & a = TARGET_LINE & cache[c][a].pending = NoOp
    & (cache[c][a].state = UC | cache[c][a].state = UD)
  ==>
  begin
    Serialize(a);
    cache[c][a].state := UD;
    cache[c][a].data  := LATEST;
  end;

  rule "re-send with AllowRetry clear"
    cache[c][a].pending != NoOp & cache[c][a].retried & credits[c] > 0
  ==>
  begin
    credits[c] := credits[c] - 1;
    cache[c][a].retried := false;
    SendReq(cache[c][a].pending, c, a, false);
  end;

end;

-- =============================================================================
-- Cluster receive
-- =============================================================================

procedure ClusterResponse(m : Message);
var c : Cluster; a : Line;
begin
    c := m.cluster;
    a := m.addr;

    switch m.kind
    case RetryAck:
      if cache[c][a].pending = NoOp | cache[c][a].retried then
        error "RetryAck without a request";
      end;
      cache[c][a].retried := true;

    case CompData:
      if cache[c][a].pending != ReadShared & cache[c][a].pending != ReadUnique then
        error "CompData without a read";
      end;
      if m.data != LATEST then error "read returns a value other than the latest write"; end;
      if a = TARGET_LINE then
        cache[c][a].state := m.state;
        cache[c][a].data  := m.data;
      end;
      cache[c][a].pending := NoOp;
      SendTxn(CompAck, c, a, m.txn);

    case Comp:
      if cache[c][a].pending != CleanUnique then error "Comp without CleanUnique"; end;
      switch cache[c][a].state
      case SC: cache[c][a].state := UC;
      case SD: cache[c][a].state := UD;
      case I:
      else error "CleanUnique completes in a unique state";
      endswitch;
      cache[c][a].pending := NoOp;
      SendTxn(CompAck, c, a, m.txn);

    case CompDBIDResp:
      switch cache[c][a].pending
      case WriteUniqueFull:
        SendTxn(NonCopyBackWrData, c, a, m.txn);
      case WriteBackFull, WriteEvictFull:
        if cache[c][a].state = I then
          SendData(CopyBackWrData, c, a, m.txn, I, 0);
        else
          SendData(CopyBackWrData, c, a, m.txn, cache[c][a].state, cache[c][a].data);
        end;
        cache[c][a].state := I;
        undefine cache[c][a].data;
      case WriteCleanFull:
        if cache[c][a].state = I then
          SendData(CopyBackWrData, c, a, m.txn, I, 0);
        else
          SendData(CopyBackWrData, c, a, m.txn, cache[c][a].state, cache[c][a].data);
        end;
        if cache[c][a].state = UD then cache[c][a].state := UC; end;
        if cache[c][a].state = SD then cache[c][a].state := SC; end;
      else
        error "CompDBIDResp without a write";
      endswitch;
      cache[c][a].pending := NoOp;

    else
      error "unexpected response";
    endswitch;
  end;

-- Clusters answer snoops from their current state, whatever they have
-- outstanding on the line, so a copy-back can lose its data here.
procedure ClusterSnoop(m : Message);
var c : Cluster; a : Line; st : CacheState;
begin
    c  := m.cluster;
    a  := m.addr;
    st := cache[c][a].state;

    if st = I then
      SendTxn(SnpResp, c, a, m.txn);
    else
      switch m.kind
      case SnpSharedFwd:
        SendData(CompData, m.peer, a, m.txn, SC, cache[c][a].data);
        SendTxn(SnpRespFwded, c, a, m.txn);
        if st = UD then cache[c][a].state := SD; end;
        if st = UC then cache[c][a].state := SC; end;
      case SnpUniqueFwd:
        if IsDirty(st) then
          SendData(CompData, m.peer, a, m.txn, UD, cache[c][a].data);
        else
          SendData(CompData, m.peer, a, m.txn, UC, cache[c][a].data);
        end;
        SendTxn(SnpRespFwded, c, a, m.txn);
        cache[c][a].state := I;
        undefine cache[c][a].data;
      case SnpCleanInvalid:
        if IsDirty(st) then
          SendData(SnpRespData, c, a, m.txn, I, cache[c][a].data);
        else
          SendTxn(SnpResp, c, a, m.txn);
        end;
        cache[c][a].state := I;
        undefine cache[c][a].data;
      case SnpMakeInvalid:
        SendTxn(SnpResp, c, a, m.txn);
        cache[c][a].state := I;
        undefine cache[c][a].data;
      endswitch;
    end;
  end;

ruleset c : Cluster; a : Line do

  rule "cluster receives a response"
    rsp_ch[c][a].valid
  ==>
  var m : Message;
  begin
    m := rsp_ch[c][a];
    undefine rsp_ch[c][a];
    rsp_ch[c][a].valid := false;
    ClusterResponse(m);
  end;

end;

ruleset c : Cluster do

  rule "cluster receives PCrdGrant"
    grant_ch[c] > 0
  ==>
  begin
    grant_ch[c] := grant_ch[c] - 1;
    credits[c]  := credits[c] + 1;
  end;

end;

ruleset t : Tracker; c : Cluster do

  rule "cluster answers a snoop"
    snp_ch[t][c].valid
  ==>
  var m : Message;
  begin
    m := snp_ch[t][c];
    undefine snp_ch[t][c];
    snp_ch[t][c].valid := false;
    ClusterSnoop(m);
  end;

  -- a dirty owner may decline to forward and return the line instead
  rule "cluster declines a forwarding snoop"
    snp_ch[t][c].valid
    & (snp_ch[t][c].kind = SnpSharedFwd | snp_ch[t][c].kind = SnpUniqueFwd)
    & IsDirty(cache[c][snp_ch[t][c].addr].state)
  ==>
  var a : Line;
  begin
    a := snp_ch[t][c].addr;
    undefine snp_ch[t][c];
    snp_ch[t][c].valid := false;
    SendData(SnpRespData, c, a, t, I, cache[c][a].data);
    cache[c][a].state := I;
    undefine cache[c][a].data;
  end;

end;

-- =============================================================================
-- Ingress and retry
-- =============================================================================

procedure Accept(t : Tracker; m : Message);
begin
  undefine trk[t];
  trk[t].state   := TBusy;
  trk[t].op      := m.op;
  trk[t].cluster := m.cluster;
  trk[t].addr    := m.addr;
  trk[t].linked  := false;
  trk[t].running := false;
  for c : Cluster do trk[t].snoop[c] := false; end;
end;

function IngressOpen() : boolean;
begin
  return AnyFree() & IngressUsed() < NUM_TRACKERS - INTERNAL_TRACKERS & !AnyRetry();
end;

ruleset c : Cluster; a : Line; t : Tracker do

  rule "ingress accepts"
    req_ch[c][a].valid & req_ch[c][a].retry & trk[t].state = TFree & IngressOpen()
  ==>
  var m : Message;
  begin
    m := req_ch[c][a];
    undefine req_ch[c][a];
    req_ch[c][a].valid := false;
    Accept(t, m);
  end;

  rule "ingress accepts a re-sent request"
    req_ch[c][a].valid & !req_ch[c][a].retry
    & trk[t].state = TReserved & trk[t].cluster = c
  ==>
  var m : Message;
  begin
    m := req_ch[c][a];
    undefine req_ch[c][a];
    req_ch[c][a].valid := false;
    Accept(t, m);
  end;

end;

ruleset c : Cluster; a : Line do

  rule "ingress retries"
    req_ch[c][a].valid & req_ch[c][a].retry & !IngressOpen()
  ==>
  begin
    undefine req_ch[c][a];
    req_ch[c][a].valid := false;
    retries[c] := retries[c] + 1;
    Send(RetryAck, c, a);
  end;

  rule "re-sent request finds no reserved tracker"
    req_ch[c][a].valid & !req_ch[c][a].retry
    & !exists t : Tracker do trk[t].state = TReserved & trk[t].cluster = c end
  ==>
  begin
    error "request with AllowRetry clear was not accepted";
  end;

end;

ruleset c : Cluster; t : Tracker do

  rule "grant a retry credit"
    retries[c] > 0 & trk[t].state = TFree
    & IngressUsed() < NUM_TRACKERS - INTERNAL_TRACKERS
  ==>
  begin
    retries[c]     := retries[c] - 1;
    trk[t].state   := TReserved;
    trk[t].cluster := c;
    grant_ch[c]    := grant_ch[c] + 1;
  end;

end;

-- =============================================================================
-- Trackers
-- =============================================================================

function LineBusy(a : Line) : boolean;
begin
  return chain[a].count > 0 | chain[a].wb;
end;

ruleset t : Tracker; u : Tracker; alloc : boolean do

  rule "pipeline pass"
    trk[t].state = TBusy & trk[t].op != Victim & !trk[t].running
    & ((!trk[t].linked & !LineBusy(trk[t].addr)) | (trk[t].linked & Owner(t)))
    & PassReady(t, u, alloc)
  ==>
  begin
    if !trk[t].linked then
      Enqueue(t, trk[t].addr);
      trk[t].linked := true;
    end;
    Pass(t, u, alloc);
  end;

end;

ruleset t : Tracker do

  rule "pipeline pass links behind the line's chain"
    trk[t].state = TBusy & !trk[t].linked & LineBusy(trk[t].addr)
  ==>
  begin
    Enqueue(t, trk[t].addr);
    trk[t].linked := true;
  end;

end;

ruleset t : Tracker do

  rule "victim tracker sends its snoops"
    trk[t].state = TBusy & trk[t].op = Victim & !trk[t].running & Owner(t)
  ==>
  begin
    SnoopVictim(t);
  end;

end;

rule "write-back entry drains"
  wb.valid
==>
var a : Line;
begin
  a := wb.addr;
  mem[a] := wb.data;
  chain[a].wb := false;
  if chain[a].count = 0 then
    sf_rec[a]  := false;
    slc_rec[a] := false;
  end;
  undefine wb;
  wb.valid := false;
end;

-- =============================================================================
-- Invariants
-- =============================================================================

invariant "single writer or multiple readers"
  forall a : Line do
    forall c : Cluster do
      (cache[c][a].state = UC | cache[c][a].state = UD) ->
        forall d : Cluster do d != c -> cache[d][a].state = I end
    end
  end;

invariant "every cached copy holds the latest value"
  forall a : Line do
    forall c : Cluster do
      cache[c][a].state != I -> cache[c][a].data = LATEST
    end
  end;

-- A copy also counts as recorded while a tracker owes it a snoop or awaits
-- its copy-back data, because P3 writes the final SF state.
invariant "SF is a superset of cached copies"
  forall a : Line do
    forall c : Cluster do
      cache[c][a].state != I ->
        (Listed(c, a)
         | exists t : Tracker do
             trk[t].state = TBusy & trk[t].addr = a
             & (trk[t].snoop[c]
                | (trk[t].running & trk[t].op != Victim & trk[t].expect_cb
                   & trk[t].want_data & trk[t].cluster = c))
           end)
    end
  end;

invariant "SF lists every requester with data in flight"
  forall c : Cluster do
    forall a : Line do
      (rsp_ch[c][a].valid & rsp_ch[c][a].kind = CompData) -> Listed(c, a)
    end
  end;

invariant "a way record names the line in that way"
  forall a : Line do
    (sf_rec[a] -> (!sf.valid | sf.tag = a)) & (slc_rec[a] -> (!slc.valid | slc.tag = a))
  end;

invariant "memory image at quiescence"
  Quiet() ->
    forall a : Line do
      (forall c : Cluster do !IsDirty(cache[c][a].state) end
         -> HomeValue(a) = LATEST)
      & ((slc.valid & slc.tag = a & !slc.dirty) -> mem[a] = slc.data)
    end;

invariant "SF owner exact at quiescence"
  Quiet() ->
    forall a : Line do
      forall c : Cluster do
        (cache[c][a].state = UC | IsDirty(cache[c][a].state)) ->
          (sf.valid & sf.tag = a & sf.has_own & sf.owner = c)
      end
    end;

-- =============================================================================
-- Meetings on the target line
-- =============================================================================

-- A plan of op x is in progress on the target line while a request of op y
-- is outstanding there. With one ingress tracker the second request is
-- always retried, so in the retry configurations it never holds a tracker.
function Meet(x : Opcode; y : Opcode) : boolean;
begin
  return (exists t : Tracker do
            trk[t].state = TBusy & trk[t].op = x & trk[t].running
            & trk[t].addr = TARGET_LINE
          end)
         & exists c : Cluster do cache[c][TARGET_LINE].pending = y end;
end;

-- A configuration without both request types hits these trivially, because
-- rumur reports a cover that is never hit as an error.
cover "ReadUnique in progress, CleanUnique outstanding"
  !(READ_UNIQUES & CLEAN_UNIQUES) | Meet(ReadUnique, CleanUnique);

cover "CleanUnique in progress, ReadUnique outstanding"
  !(READ_UNIQUES & CLEAN_UNIQUES) | Meet(CleanUnique, ReadUnique);

cover "ReadUnique in progress, WriteUniqueFull outstanding"
  !(READ_UNIQUES & WRITE_UNIQUES) | Meet(ReadUnique, WriteUniqueFull);

cover "WriteUniqueFull in progress, ReadUnique outstanding"
  !(READ_UNIQUES & WRITE_UNIQUES) | Meet(WriteUniqueFull, ReadUnique);

cover "CleanUnique in progress, WriteUniqueFull outstanding"
  !(CLEAN_UNIQUES & WRITE_UNIQUES) | Meet(CleanUnique, WriteUniqueFull);

cover "WriteUniqueFull in progress, CleanUnique outstanding"
  !(CLEAN_UNIQUES & WRITE_UNIQUES) | Meet(WriteUniqueFull, CleanUnique);

-- a CleanUnique whose copy another request invalidated before its pass
cover "Comp to a CleanUnique that lost its copy"
  !(CLEAN_UNIQUES & (READ_UNIQUES | WRITE_UNIQUES))
  | exists c : Cluster do
      rsp_ch[c][TARGET_LINE].valid & rsp_ch[c][TARGET_LINE].kind = Comp
      & cache[c][TARGET_LINE].state = I
    end;

cover "SnpUniqueFwd in flight beside a WriteUniqueFull"
  !(READ_UNIQUES & WRITE_UNIQUES)
  | (exists t : Tracker do
       exists c : Cluster do
         snp_ch[t][c].valid & snp_ch[t][c].kind = SnpUniqueFwd
       end
     end
     & exists c : Cluster do cache[c][TARGET_LINE].pending = WriteUniqueFull end);

-- Once the clusters stop issuing, stores and evictions included, the slice
-- must drain. A state with work left and no rule to fire is a deadlock.
-- The clusters stop only where nothing is in flight, no re-send is due and
-- the write-back entry is empty. Each of these leaves a rule to fire after the
-- stop, so every state in which only the clusters could move is still reached.
rule "clusters stop"
  !stopped & !wb.valid & !InFlight()
  & forall c : Cluster do
      forall a : Line do !(cache[c][a].retried & credits[c] > 0) end
    end
==>
begin
  stopped := true;
end;

rule "drained"
  stopped & Quiet()
==>
begin
  stopped := true;
end;
