-- =============================================================================
-- th_pipeline.m : cycle model of the P0 to P3 tag window
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

-- The first SET0_LINES lines share set 0 and its two SF ways, and the rest
-- sit in set 1 on the same tag bank, so passes of both sets overlap in the
-- pipeline. Lines 0 and 1 see ReadAlloc, WriteUnique and CopyBack (with
-- COPYBACKS), and the rest plain reads, with ReadAlloc also on line 2 of set
-- 0 under TAIL_ALLOC_READS.
--
-- One internal tracker slot, not two, because with one internal tracker a
-- second slot would hold a tracker that requests could use.
const
  NUM_LINES         : 3;
  SET0_LINES        : 2;
  NUM_SETS          : 2;
  NUM_TRACKERS      : 3;
  INTERNAL_TRACKERS : 1;
  INTERNAL_SLOTS    : 1;
  TAIL_ALLOC_READS  : false;
  COPYBACKS         : true;

-- =============================================================================
-- Types
-- =============================================================================

type
  Line    : 0..NUM_LINES - 1;
  Set     : 0..NUM_SETS - 1;
  Way     : scalarset(2);
  Tracker : scalarset(NUM_TRACKERS);
  Depth   : 0..NUM_TRACKERS;

  -- Unused is a reservation handed back
  Kind : enum { Read, ReadAlloc, WriteUnique, CopyBack, Victim, Unused };

  -- TSlot is free in the internal slot, TReserved held for a parked pass
  TrackerState : enum { TFree, TSlot, TReserved, TIngress, TPipe, TWaiting,
                        TReplay, TParked, TActive };

  Resource : enum { OnTracker, OnWriteBack, OnWay };

  Action : enum { Link, Park, Commit };

  SfWay : record
    valid : boolean;
    tag   : Line;
  end;

  Row : record
    sf        : array [Way] of SfWay;
    slc_valid : boolean;
    slc_tag   : Line;
    slc_dirty : boolean;
  end;

  -- one hazard entry per tracker, the record travels along the chain
  HazardEntry : record
    valid    : boolean;
    line     : Line;
    owner    : boolean;
    has_next : boolean;
    next     : Tracker;
    sf_rec   : boolean;
    sf_way   : Way;
    slc_rec  : boolean;
  end;

  WbHazard : record
    valid    : boolean;
    line     : Line;
    has_next : boolean;
    next     : Tracker;
    sf_rec   : boolean;
    sf_way   : Way;
  end;

  TrackerEntry : record
    state   : TrackerState;
    kind    : Kind;
    line    : Line;
    counted : boolean;        -- counted against the requests
    has_rsv : boolean;        -- reserved tracker for its SF victim
    rsv     : Tracker;
    waits   : Resource;
  end;

  Stage : record
    valid  : boolean;
    trk    : Tracker;
    set    : Set;
    row    : Row;             -- tag outputs, from P1
    busy   : boolean;         -- hazard CAM hit, from P1
    tail_wb  : boolean;
    tail     : Tracker;
    sf_lock  : array [Way] of boolean;
    slc_lock : boolean;
    action   : Action;        -- decision, from P2
    waits    : Resource;
    new_row  : Row;
    sf_rec   : boolean;
    sf_way   : Way;
    slc_rec  : boolean;
    sf_victim   : boolean;
    sf_vline    : Line;
    slc_victim  : boolean;    -- dirty SLC victim to the write-back entry
    slc_vline   : Line;
  end;

  WriteBuffer : record
    valid : boolean;
    set   : Set;
    row   : Row;
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  bank    : array [Set] of Row;
  wbuf    : WriteBuffer;
  decided : array [Set] of Row;      -- every committed decision, for the P1 check
  p1      : Stage;
  p2      : Stage;
  p3      : Stage;
  haz     : array [Tracker] of HazardEntry;
  wbe     : WbHazard;
  trk     : array [Tracker] of TrackerEntry;
  replay  : array [Depth] of Tracker;
  replays : Depth;
  parked  : array [Depth] of Tracker;
  parks   : Depth;
  stopped : boolean;

-- =============================================================================
-- Helpers
-- =============================================================================

function SetOf(l : Line) : Set;
begin
  if l < SET0_LINES then return 0; end;
  return 1;
end;

function Idle(t : Tracker) : boolean;
begin
  return trk[t].state = TFree | trk[t].state = TSlot;
end;

-- A request tracker handed on to a parked pass stays counted until it is
-- freed to th_ingress.
function IngressUsed() : Depth;
var n : Depth;
begin
  n := 0;
  for t : Tracker do
    if !Idle(t) & trk[t].counted then n := n + 1; end;
  end;
  return n;
end;

function Slots() : Depth;
var n : Depth;
begin
  n := 0;
  for t : Tracker do
    if trk[t].state = TSlot then n := n + 1; end;
  end;
  return n;
end;

function LineBusy(l : Line; t : Tracker) : boolean;
begin
  return (wbe.valid & wbe.line = l)
         | exists x : Tracker do x != t & haz[x].valid & haz[x].line = l end;
end;

function Owners(l : Line) : Depth;
var n : Depth;
begin
  n := 0;
  if wbe.valid & wbe.line = l then n := n + 1; end;
  for x : Tracker do
    if haz[x].valid & haz[x].line = l & haz[x].owner then n := n + 1; end;
  end;
  return n;
end;

-- Ways recorded by the pass's own line are left out of its mask, so a woken
-- waiter is never blocked by the record it inherited.
function SfLocked(s : Set; w : Way; l : Line) : boolean;
begin
  return (wbe.valid & wbe.sf_rec & wbe.sf_way = w & SetOf(wbe.line) = s & wbe.line != l)
         | exists x : Tracker do
             haz[x].valid & haz[x].sf_rec & haz[x].sf_way = w
             & SetOf(haz[x].line) = s & haz[x].line != l
           end;
end;

function SlcLocked(s : Set; l : Line) : boolean;
begin
  return exists x : Tracker do
           haz[x].valid & haz[x].slc_rec & SetOf(haz[x].line) = s & haz[x].line != l
         end;
end;

function SameRow(x : Row; y : Row) : boolean;
begin
  if x.slc_valid != y.slc_valid then return false; end;
  if x.slc_valid & (x.slc_tag != y.slc_tag | x.slc_dirty != y.slc_dirty) then return false; end;
  return forall w : Way do
           x.sf[w].valid = y.sf[w].valid & (x.sf[w].valid -> x.sf[w].tag = y.sf[w].tag)
         end;
end;

function Quiet() : boolean;
begin
  return !p1.valid & !p2.valid & !p3.valid & !wbe.valid
         & forall t : Tracker do Idle(t) end;
end;

-- =============================================================================
-- Queues
-- =============================================================================

procedure PushReplay(t : Tracker);
begin
  if replays = NUM_TRACKERS then error "replay FIFO overflow"; end;
  replay[replays] := t;
  replays := replays + 1;
  trk[t].state := TReplay;
end;

procedure PopReplay();
begin
  for i : Depth do
    if i < replays - 1 then replay[i] := replay[i + 1]; end;
  end;
  replays := replays - 1;
  undefine replay[replays];
end;

procedure RemoveParked(i : Depth);
begin
  for j : Depth do
    if j >= i & j < parks - 1 then parked[j] := parked[j + 1]; end;
  end;
  parks := parks - 1;
  undefine parked[parks];
end;

function ParkedOn(r : Resource) : boolean;
begin
  return exists i : Depth do i < parks & trk[parked[i]].waits = r end;
end;

-- freed tracker to the oldest parked pass
procedure WakeOnTracker(x : Tracker);
var found : boolean; idx : Depth; t : Tracker;
begin
  found := false;
  for i : Depth do
    if !found & i < parks then
      if trk[parked[i]].waits = OnTracker then found := true; idx := i; end;
    end;
  end;
  if !found then error "tracker freed to an empty list"; end;
  t := parked[idx];
  RemoveParked(idx);
  undefine trk[t].waits;
  trk[t].has_rsv := true;
  trk[t].rsv     := x;
  PushReplay(t);
end;

-- wake every pass parked on r
procedure WakeAll(r : Resource);
var kept : Depth; t : Tracker;
begin
  kept := 0;
  for i : Depth do
    if i < parks then
      t := parked[i];
      if trk[t].waits = r then
        undefine trk[t].waits;
        PushReplay(t);
      else
        parked[kept] := t;
        kept := kept + 1;
      end;
    end;
  end;
  for i : Depth do
    if i >= kept then undefine parked[i]; end;
  end;
  parks := kept;
end;

-- =============================================================================
-- Hazard table
-- =============================================================================

procedure ClearHazard(t : Tracker);
begin
  undefine haz[t];
  haz[t].valid := false;
end;

-- the next waiter becomes owner, a woken request replays, a victim starts
procedure HandOver(n : Tracker);
begin
  haz[n].owner := true;
  if trk[n].kind = Victim then
    trk[n].state := TActive;
  else
    PushReplay(n);
  end;
end;

procedure ReleaseTracker(t : Tracker);
var n : Tracker; rec : boolean; counted : boolean;
begin
  if haz[t].valid then
    if !haz[t].owner then error "waiter completes"; end;
    if haz[t].has_next then
      n := haz[t].next;
      haz[n].sf_rec  := haz[t].sf_rec;
      haz[n].slc_rec := haz[t].slc_rec;
      if haz[t].sf_rec then haz[n].sf_way := haz[t].sf_way; end;
      HandOver(n);
      ClearHazard(t);
    else
      rec := haz[t].sf_rec;
      ClearHazard(t);
      if rec then WakeAll(OnWay); end;
    end;
  end;

  -- to the tracker list first, still counted
  counted := trk[t].counted;
  undefine trk[t];
  if ParkedOn(OnTracker) then
    trk[t].state   := TReserved;
    trk[t].counted := counted;
    WakeOnTracker(t);
  else
    trk[t].state := TFree;
  end;
end;

-- =============================================================================
-- Tag bank
-- =============================================================================

-- A row write goes to the array unless the bank is read this cycle, when it
-- waits in the write buffer. A full buffer drains first.
procedure BankWrite(s : Set; r : Row; read : boolean);
begin
  if read then
    if wbuf.valid then error "tag write buffer overflow"; end;
    wbuf.valid := true;
    wbuf.set   := s;
    wbuf.row   := r;
  elsif wbuf.valid then
    bank[wbuf.set] := wbuf.row;
    wbuf.set := s;
    wbuf.row := r;
  else
    bank[s] := r;
  end;
end;

procedure ClearStage(var p : Stage);
begin
  undefine p;
  p.valid := false;
end;

-- =============================================================================
-- P1: tag outputs, hazard CAM, locked-way masks
-- =============================================================================

procedure StageP1(var p : Stage);
var l : Line; t : Tracker;
begin
  t := p.trk;
  l := trk[t].line;
  p.busy := !(haz[t].valid & haz[t].owner) & LineBusy(l, t);
  p.tail_wb := false;
  if p.busy then
    if wbe.valid & wbe.line = l & !wbe.has_next then p.tail_wb := true; end;
    for x : Tracker do
      if haz[x].valid & haz[x].line = l & !haz[x].has_next then p.tail := x; end;
    end;
  end;
  -- Fields that P2 will not read stay undefined, to keep the state count down
  if !p.busy & (trk[t].kind = Read | trk[t].kind = ReadAlloc) then
    for w : Way do p.sf_lock[w] := SfLocked(p.set, w, l); end;
  end;
  if !p.busy & (trk[t].kind = ReadAlloc | trk[t].kind = CopyBack) then
    p.slc_lock := SlcLocked(p.set, l);
  end;
  if p.busy & !p.tail_wb then undefine p.row; end;
end;

-- =============================================================================
-- P2: decision
-- =============================================================================

-- P3 reads the row only to give a write-back entry its record, and the
-- decision fields only of its own action
procedure TrimP2(var p : Stage);
begin
  undefine p.busy;
  undefine p.sf_lock;
  undefine p.slc_lock;
  if p.action != Link then
    undefine p.tail_wb;
    undefine p.tail;
  end;
  if !(p.action = Link & p.tail_wb) then undefine p.row; end;
  if p.action != Commit then
    undefine p.new_row;
    undefine p.sf_rec;
    undefine p.sf_way;
    undefine p.slc_rec;
    undefine p.sf_victim;
    undefine p.sf_vline;
    undefine p.slc_victim;
    undefine p.slc_vline;
  else
    if !p.sf_rec then undefine p.sf_way; end;
    if !p.sf_victim then undefine p.sf_vline; end;
    if !p.slc_victim then undefine p.slc_vline; end;
  end;
end;

procedure StageP2(var p : Stage; pick : Way; offered : boolean);
var
  t      : Tracker;
  l      : Line;
  hit    : boolean;
  hw     : Way;
  found  : boolean;
  vw     : Way;
  alloc  : boolean;
  victim : boolean;
begin
  t := p.trk;
  l := trk[t].line;
  p.sf_victim  := false;
  p.slc_victim := false;
  p.sf_rec     := false;
  p.slc_rec    := false;
  p.action     := Commit;

  if p.busy then
    p.action := Link;
    return;
  end;
  p.new_row := p.row;

  hit := false;
  for w : Way do
    if p.row.sf[w].valid & p.row.sf[w].tag = l then hit := true; hw := w; end;
  end;

  -- SF lookup and victim choice
  if trk[t].kind = Read | trk[t].kind = ReadAlloc then
    if hit then
      p.sf_rec := true;
      p.sf_way := hw;
    else
      found  := false;
      victim := false;
      if haz[t].valid & haz[t].sf_rec then
        -- an inherited record names the way to allocate
        found := true;
        vw    := haz[t].sf_way;
        if p.sf_lock[vw] then error "inherited way locked by another line"; end;
        if p.row.sf[vw].valid then error "inherited way holds another line"; end;
      else
        for w : Way do
          if !found & !p.row.sf[w].valid & !p.sf_lock[w] then found := true; vw := w; end;
        end;
        if !found & !p.sf_lock[pick] then found := true; vw := pick; victim := true; end;
        for w : Way do
          if !found & !p.sf_lock[w] then found := true; vw := w; victim := true; end;
        end;
      end;
      if !found then
        p.action := Park;
        p.waits  := OnWay;
        return;
      end;
      -- A pass without a reservation parks behind the list even when the
      -- slot is offered.
      if victim & !trk[t].has_rsv & (ParkedOn(OnTracker) | !offered) then
        p.action := Park;
        p.waits  := OnTracker;
        return;
      end;
      if victim then
        p.sf_victim := true;
        p.sf_vline  := p.row.sf[vw].tag;
      end;
      p.new_row.sf[vw].valid := true;
      p.new_row.sf[vw].tag   := l;
      p.sf_rec := true;
      p.sf_way := vw;
    end;
  end;

  if trk[t].kind = WriteUnique then
    if hit then
      p.new_row.sf[hw].valid := false;
      undefine p.new_row.sf[hw].tag;
      p.sf_rec := true;
      p.sf_way := hw;
    end;
    if p.row.slc_valid & p.row.slc_tag = l then
      p.slc_rec := true;
      if !p.row.slc_dirty then
        p.new_row.slc_valid := false;
        undefine p.new_row.slc_tag;
        undefine p.new_row.slc_dirty;
      end;
    end;
  end;

  if trk[t].kind = CopyBack & hit then
    p.sf_rec := true;
    p.sf_way := hw;
  end;

  -- SLC hit or allocation
  alloc := trk[t].kind = ReadAlloc | (trk[t].kind = CopyBack & hit);
  if trk[t].kind != WriteUnique then
    if p.row.slc_valid & p.row.slc_tag = l then
      p.slc_rec := true;
      if trk[t].kind = CopyBack & hit then p.new_row.slc_dirty := true; end;
    elsif alloc & !p.slc_lock then
      if p.row.slc_valid & p.row.slc_dirty then
        if wbe.valid then
          p.action := Park;
          p.waits  := OnWriteBack;
          return;
        end;
        p.slc_victim := true;
        p.slc_vline  := p.row.slc_tag;
      end;
      p.new_row.slc_valid := true;
      p.new_row.slc_tag   := l;
      p.new_row.slc_dirty := trk[t].kind = CopyBack;
      p.slc_rec := true;
    end;
  end;
end;

-- =============================================================================
-- P3: commit
-- =============================================================================

-- unused reservation, released later
procedure HandBack(t : Tracker);
var x : Tracker;
begin
  if trk[t].has_rsv then
    x := trk[t].rsv;
    if trk[x].state != TReserved then error "reserved tracker lost"; end;
    trk[x].state := TActive;
    trk[x].kind  := Unused;
    trk[x].has_rsv := false;
    trk[t].has_rsv := false;
    undefine trk[t].rsv;
  end;
end;

-- resources released since P1
function Available(r : Resource; s : Set; l : Line) : boolean;
begin
  switch r
  case OnTracker:   return !ParkedOn(OnTracker) & exists x : Tracker do Idle(x) end;
  case OnWriteBack: return !wbe.valid;
  case OnWay:       return exists w : Way do !SfLocked(s, w, l) end;
  endswitch;
  return false;
end;

procedure StageP3(var p : Stage; read : boolean);
var t : Tracker; l : Line; v : Tracker; found : boolean; b : Line; dropped : boolean;
    counted : boolean;
begin
  t := p.trk;
  l := trk[t].line;

  switch p.action
  case Link:
    -- The tail seen at P1 may have completed since, and then nothing would
    -- wake this pass. It replays instead.
    if p.tail_wb then
      if wbe.valid & wbe.line = l & !wbe.has_next then
        wbe.has_next := true;
        wbe.next     := t;
        found := true;

        -- The first waiter read its line's SF row, so it gives the entry the
        -- way to lock. The creating pass may not have read that row.
        for w : Way do
          if p.row.sf[w].valid & p.row.sf[w].tag = l then
            wbe.sf_rec := true;
            wbe.sf_way := w;
          end;
        end;
      else
        found := false;
      end;
    else
      found := haz[p.tail].valid & haz[p.tail].line = l & !haz[p.tail].has_next;
      if found then
        haz[p.tail].has_next := true;
        haz[p.tail].next     := t;
      end;
    end;
    if found then
      undefine haz[t];
      haz[t].valid    := true;
      haz[t].line     := l;
      haz[t].owner    := false;
      haz[t].has_next := false;
      haz[t].sf_rec   := false;
      haz[t].slc_rec  := false;
      trk[t].state := TWaiting;
      -- a waiter keeps no reservation, which the owner ahead may need
      HandBack(t);
    else
      PushReplay(t);
    end;

  case Park:
    -- A resource released after P1 has already sent its wake-up, so the
    -- pass replays rather than park behind it.
    if Available(p.waits, p.set, l) then
      PushReplay(t);
    else
      trk[t].waits := p.waits;
      trk[t].state := TParked;
      parked[parks] := t;
      parks := parks + 1;
    end;

  case Commit:
    -- dirty SLC victim to the write-back entry
    if p.slc_victim then
      if LineBusy(p.slc_vline, t) then error "SLC victim is a line in use"; end;
      if wbe.valid then error "write-back entry taken twice"; end;
      wbe.valid    := true;
      wbe.line     := p.slc_vline;
      wbe.has_next := false;
      wbe.sf_rec   := false;
      undefine wbe.sf_way;
    end;

    -- SF victim to an internal tracker
    if p.sf_victim then
      b := p.sf_vline;
      if exists x : Tracker do haz[x].valid & haz[x].line = b end then
        error "SF victim is a line in use";
      end;
      -- reserved tracker, else the slot
      if trk[t].has_rsv then
        v := trk[t].rsv;
        if trk[v].state != TReserved then error "reserved tracker lost"; end;
        counted := trk[v].counted;
        trk[t].has_rsv := false;
        undefine trk[t].rsv;
      else
        if ParkedOn(OnTracker) then error "victim tracker taken past a parked pass"; end;
        found := false;
        for x : Tracker do
          if !found & trk[x].state = TSlot then found := true; v := x; end;
        end;
        if !found then error "no internal tracker at P3"; end;
        counted := false;
      end;
      undefine trk[v];
      trk[v].kind    := Victim;
      trk[v].line    := b;
      trk[v].counted := counted;
      trk[v].has_rsv := false;
      undefine haz[v];
      haz[v].valid    := true;
      haz[v].line     := b;
      haz[v].has_next := false;
      haz[v].sf_rec   := false;

      -- The victim may write snooped dirty data into its SLC copy later, so
      -- the dirty bit is set now.
      haz[v].slc_rec := p.new_row.slc_valid & p.new_row.slc_tag = b;
      if haz[v].slc_rec then p.new_row.slc_dirty := true; end;

      -- a write-back entry still holding the line goes first
      if wbe.valid & wbe.line = b then
        if wbe.has_next then error "write-back entry already has a waiter"; end;
        wbe.has_next := true;
        wbe.next     := v;
        haz[v].owner := false;
        trk[v].state := TWaiting;
      else
        haz[v].owner := true;
        trk[v].state := TActive;
      end;
    end;

    BankWrite(p.set, p.new_row, read);
    decided[p.set] := p.new_row;

    dropped := false;
    if !haz[t].valid then
      undefine haz[t];
      haz[t].valid    := true;
      haz[t].line     := l;
      haz[t].owner    := true;
      haz[t].has_next := false;
    else
      dropped := haz[t].sf_rec & !p.sf_rec;
    end;
    haz[t].sf_rec  := p.sf_rec;
    haz[t].slc_rec := p.slc_rec;
    if p.sf_rec then haz[t].sf_way := p.sf_way; else undefine haz[t].sf_way; end;
    trk[t].state := TActive;
    HandBack(t);
    if dropped then WakeAll(OnWay); end;
  endswitch;
end;

-- =============================================================================
-- Clock
-- =============================================================================

function Interlock(s : Set) : boolean;
begin
  return (p1.valid & p1.set = s) | (p2.valid & p2.set = s) | (p3.valid & p3.set = s)
         | (wbuf.valid & wbuf.set = s);
end;

function Candidate(t : Tracker) : boolean;
begin
  return trk[t].state = TIngress | (replays > 0 & replay[0] = t);
end;

-- P0 holds off when the bank's write buffer is full and P3 writes this cycle
function CanLaunch(t : Tracker) : boolean;
begin
  return Candidate(t) & !Interlock(SetOf(trk[t].line))
         & !(wbuf.valid & p3.valid & p3.action = Commit);
end;

procedure Clock(launch : boolean; pick : Way);
var n2 : Stage; n3 : Stage; taking : boolean; found : boolean;
begin
  ClearStage(n2);
  ClearStage(n3);

  -- P3, and its take of the slot
  taking := p3.valid & p3.action = Commit & p3.sf_victim & !trk[p3.trk].has_rsv;
  if p3.valid then StageP3(p3, launch); end;
  if !launch & wbuf.valid & !(p3.valid & p3.action = Commit) then
    bank[wbuf.set] := wbuf.row;
    undefine wbuf;
    wbuf.valid := false;
  end;

  -- P2
  if p2.valid then
    n3 := p2;
    -- the pass behind a taking pass sees no slot
    StageP2(n3, pick, Slots() > 0 & !taking);
    TrimP2(n3);
  end;

  -- P1
  if p1.valid then
    n2 := p1;
    StageP1(n2);
  end;

  ClearStage(p1);
  p2 := n2;
  p3 := n3;

  -- Slot refill at the end of the cycle, so a tracker freed before a cycle
  -- reaches P2 in the cycle after.
  if Slots() < INTERNAL_SLOTS then
    found := false;
    for x : Tracker do
      if !found & trk[x].state = TFree then found := true; trk[x].state := TSlot; end;
    end;
  end;
end;

procedure Launch(t : Tracker);
var s : Set;
begin
  s := SetOf(trk[t].line);
  if !SameRow(bank[s], decided[s]) then
    error "tags read at P1 miss an earlier decision";
  end;
  if trk[t].state = TReplay then PopReplay(); end;
  trk[t].state := TPipe;
  p1.valid := true;
  p1.trk   := t;
  p1.set   := s;
  p1.row   := bank[s];
end;

-- =============================================================================
-- Start state
-- =============================================================================

startstate
begin
  for s : Set do
    undefine bank[s];
    for w : Way do bank[s].sf[w].valid := false; end;
    bank[s].slc_valid := false;
    decided[s] := bank[s];
  end;
  undefine wbuf;
  wbuf.valid := false;
  ClearStage(p1);
  ClearStage(p2);
  ClearStage(p3);
  for t : Tracker do
    ClearHazard(t);
    undefine trk[t];
    trk[t].state := TFree;
  end;
  undefine wbe;
  wbe.valid := false;
  undefine replay;
  replays := 0;
  undefine parked;
  parks := 0;
  stopped := false;
end;

-- =============================================================================
-- Rules
-- =============================================================================

ruleset t : Tracker; pick : Way do

  rule "cycle with a launch at P0"
    CanLaunch(t)
  ==>
  begin
    Clock(true, pick);
    Launch(t);
  end;

end;

ruleset pick : Way do

  -- P0 launches whenever a candidate may go
  rule "cycle without a launch"
    (p1.valid | p2.valid | p3.valid | wbuf.valid)
    & !exists t : Tracker do CanLaunch(t) end
  ==>
  begin
    Clock(false, pick);
  end;

end;

ruleset t : Tracker; l : Line; k : Kind do

  rule "request arrives"
    !stopped & k != Victim & k != Unused & trk[t].state = TFree
    & IngressUsed() < NUM_TRACKERS - INTERNAL_TRACKERS
    & (SetOf(l) = 1 -> k = Read)
    & (l < 2 -> k != Read)
    & (k = CopyBack -> COPYBACKS)
    & ((l >= 2 & SetOf(l) = 0) -> (k = Read | (k = ReadAlloc & TAIL_ALLOC_READS & l = 2)))
  ==>
  begin
    undefine trk[t];
    trk[t].state   := TIngress;
    trk[t].kind    := k;
    trk[t].line    := l;
    trk[t].counted := true;
    trk[t].has_rsv := false;
  end;

end;

ruleset t : Tracker; dirty : boolean do

  rule "tracker completes its plan"
    trk[t].state = TActive & (dirty -> (trk[t].kind = Victim & haz[t].slc_rec))
  ==>
  var s : Set;
  begin
    -- a victim that collected dirty data writes its SLC copy
    if dirty then
      s := SetOf(haz[t].line);
      if !(decided[s].slc_valid & decided[s].slc_tag = haz[t].line) then
        error "victim writes an SLC way that lost its line";
      end;
      if !decided[s].slc_dirty then error "dirty data written under a clean SLC tag"; end;
    end;
    ReleaseTracker(t);
  end;

end;

rule "write-back entry completes"
  wbe.valid
==>
begin
  if wbe.has_next then
    if wbe.sf_rec then
      haz[wbe.next].sf_rec := true;
      haz[wbe.next].sf_way := wbe.sf_way;
    end;
    HandOver(wbe.next);
  end;
  undefine wbe;
  wbe.valid := false;
  WakeAll(OnWriteBack);
end;

-- =============================================================================
-- Invariants
-- =============================================================================

invariant "no SF way holds two lines"
  forall s : Set do
    forall w : Way do
      forall x : Way do
        (w != x & decided[s].sf[w].valid & decided[s].sf[x].valid)
          -> decided[s].sf[w].tag != decided[s].sf[x].tag
      end
    end
  end;

invariant "no way is recorded for two lines"
  forall x : Tracker do
    forall y : Tracker do
      (haz[x].valid & haz[y].valid & haz[x].line != haz[y].line
       & SetOf(haz[x].line) = SetOf(haz[y].line))
        -> (!(haz[x].sf_rec & haz[y].sf_rec & haz[x].sf_way = haz[y].sf_way)
            & !(haz[x].slc_rec & haz[y].slc_rec))
    end
  end;

invariant "a write-back record names the line in that way"
  (wbe.valid & wbe.sf_rec)
    -> (!decided[SetOf(wbe.line)].sf[wbe.sf_way].valid
        | decided[SetOf(wbe.line)].sf[wbe.sf_way].tag = wbe.line);

invariant "a way record names the line in that way"
  forall x : Tracker do
    (haz[x].valid & haz[x].sf_rec)
      -> (!decided[SetOf(haz[x].line)].sf[haz[x].sf_way].valid
          | decided[SetOf(haz[x].line)].sf[haz[x].sf_way].tag = haz[x].line)
  end;

invariant "a line never has two owners"
  forall l : Line do Owners(l) <= 1 end;

invariant "every chain has an owner"
  forall l : Line do
    (exists x : Tracker do haz[x].valid & haz[x].line = l end) -> Owners(l) = 1
  end;

-- parked list and replay FIFO
function Listed(t : Tracker) : Depth;
var n : Depth;
begin
  n := 0;
  for i : Depth do
    if i < parks & parked[i] = t then n := n + 1; end;
  end;
  return n;
end;

function Queued(t : Tracker) : Depth;
var n : Depth;
begin
  n := 0;
  for i : Depth do
    if i < replays & replay[i] = t then n := n + 1; end;
  end;
  return n;
end;

invariant "a parked pass is listed once and a listed pass is parked"
  forall t : Tracker do
    (trk[t].state = TParked -> Listed(t) = 1) & (trk[t].state != TParked -> Listed(t) = 0)
  end;

invariant "a replaying pass is queued once and a queued pass replays"
  forall t : Tracker do
    (trk[t].state = TReplay -> Queued(t) = 1) & (trk[t].state != TReplay -> Queued(t) = 0)
  end;

-- parked passes woken
invariant "no tracker is idle while a pass is parked on trackers"
  ParkedOn(OnTracker) -> forall x : Tracker do !Idle(x) end;

invariant "a pass parked on the write-back entry waits for a held entry"
  ParkedOn(OnWriteBack) -> wbe.valid;

invariant "a pass parked on SF ways finds every way locked"
  forall t : Tracker do
    (trk[t].state = TParked & trk[t].waits = OnWay)
      -> forall w : Way do SfLocked(SetOf(trk[t].line), w, trk[t].line) end
  end;

-- reservations
invariant "every reserved tracker belongs to one pass"
  forall x : Tracker do
    trk[x].state = TReserved
      -> exists t : Tracker do
           !Idle(t) & trk[t].state != TReserved & trk[t].has_rsv & trk[t].rsv = x
         end
  end;

invariant "a reservation names a reserved tracker held by no other pass"
  forall t : Tracker do
    (!Idle(t) & trk[t].state != TReserved & trk[t].has_rsv)
      -> (trk[trk[t].rsv].state = TReserved
          & (trk[t].state = TReplay | trk[t].state = TPipe | trk[t].state = TWaiting
             | (trk[t].state = TParked & trk[t].waits != OnTracker))
          & forall u : Tracker do
              (u != t & !Idle(u) & trk[u].state != TReserved & trk[u].has_rsv)
                -> trk[u].rsv != trk[t].rsv
            end)
  end;

invariant "requests hold at most their trackers"
  IngressUsed() <= NUM_TRACKERS - INTERNAL_TRACKERS & Slots() <= INTERNAL_SLOTS;

-- A state where the pass is not parked must be reachable from every state.
ruleset t : Tracker do
  liveness "a parked pass can be woken"
    trk[t].state != TParked;
end;

-- Covers, trivially hit in a configuration too small for them. rumur reports
-- a cover that is never hit as an error.
cover "a victim tracker taken from the internal slot at P3"
  NUM_SETS = 2
  | (p3.valid & p3.action = Commit & p3.sf_victim & !trk[p3.trk].has_rsv);

cover "a pass parked on trackers"
  SET0_LINES < 4
  | exists t : Tracker do trk[t].state = TParked & trk[t].waits = OnTracker end;

cover "a request tracker freed to a parked pass stays counted"
  SET0_LINES < 4
  | exists x : Tracker do trk[x].state = TReserved & trk[x].counted end;

cover "a reserved tracker becomes the victim tracker at P3"
  SET0_LINES < 4
  | (p3.valid & p3.action = Commit & p3.sf_victim & trk[p3.trk].has_rsv);

cover "a reservation handed back unused"
  SET0_LINES < 4
  | exists x : Tracker do trk[x].state = TActive & trk[x].kind = Unused end;

cover "a woken pass hands its reservation back as it links behind its line"
  SET0_LINES < 4
  | (p3.valid & p3.action = Link & trk[p3.trk].has_rsv);

invariant "a waiter holds no reservation"
  forall t : Tracker do trk[t].state = TWaiting -> !trk[t].has_rsv end;

cover "a woken pass parks on another resource with its reservation"
  SET0_LINES < 4
  | exists t : Tracker do trk[t].state = TParked & trk[t].has_rsv end;

cover "a pass that decided to park on trackers finds one at P3"
  SET0_LINES < 4
  | (p3.valid & p3.action = Park & p3.waits = OnTracker & Available(OnTracker, p3.set, trk[p3.trk].line));

cover "a pass parked on SF ways"
  NUM_TRACKERS < 4
  | exists t : Tracker do trk[t].state = TParked & trk[t].waits = OnWay end;

cover "a pass that decided to park on SF ways finds one at P3"
  NUM_TRACKERS < 4
  | (p3.valid & p3.action = Park & p3.waits = OnWay & Available(OnWay, p3.set, trk[p3.trk].line));

cover "two passes parked on trackers"
  SET0_LINES < 4
  | exists t : Tracker do exists u : Tracker do
      t != u & trk[t].state = TParked & trk[t].waits = OnTracker
      & trk[u].state = TParked & trk[u].waits = OnTracker
    end end;

cover "two passes parked on the write-back entry"
  !TAIL_ALLOC_READS
  | exists t : Tracker do exists u : Tracker do
      t != u & trk[t].state = TParked & trk[t].waits = OnWriteBack
      & trk[u].state = TParked & trk[u].waits = OnWriteBack
    end end;

-- Once requests stop, the slice must drain. A state that has work left and
-- no rule to fire is reported by the deadlock check.
rule "requests stop"
  !stopped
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
