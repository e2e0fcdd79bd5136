-- Brazos-DIR lookup pipeline model

const
  NumCores: 2;
  RegionSize: 2;
  NumBlocks: 3;
  NumRegions: 2;
  NumWays: 2;
  NumTrackers: 2;
  RetryDepth: 3;
  WriteSlots: 8;
  HistoryCycles: 2;
  BurstLength: 3;
  MaxGap: 4;
  MaxSpan: 4;
  LazyMerge: true;

type
  Core: scalarset(NumCores);
  Tracker: scalarset(NumTrackers);
  Block: 0..NumBlocks-1;
  Region: 0..NumRegions-1;
  Slot: 0..RegionSize-1;
  Way: 0..NumWays-1;
  WayOpt: 0..NumWays;
  RetryIndex: 0..RetryDepth;
  Age: 0..HistoryCycles;
  Elapsed: 0..MaxGap + 1;
  BurstCount: 0..BurstLength;

  -- PUTX stands for the PutS, PutE or PutM that matches the requester's record
  Op: enum { GETS, GETM, PUTX };
  Format: enum { F_BLOCK, F_REGION };
  BlockState: enum { B_S, B_EM };
  WaitKind: enum { W_TRACKER, W_SET, W_FREE, W_READY, W_ISSUED };
  LockKind: enum { L_BLOCK, L_REGION };

  Request: record
    core: Core;
    op: Op;
    blk: Block;
  end;

  Entry: record
    valid: boolean;
    fmt: Format;
    blk: Block;
    st: BlockState;
    sharers: array [Core] of boolean;
    owner: Core;
    reg: Region;
    pres: array [Slot] of boolean;
  end;

  SetView: array [Way] of Entry;
  WayMask: array [Way] of boolean;

  -- Tracker locks only; acknowledgements are abstracted into a free retirement
  TrackerEntry: record
    active: boolean;
    fresh: boolean;
    lock: LockKind;
    blk: Block;
    reg: Region;
    way: WayOpt;
  end;

  RetryEntry: record
    req: Request;
    wait: WaitKind;
    tid: Tracker;
  end;

  -- A lookup in S2 to S4
  Lookup: record
    valid: boolean;
    req: Request;
    rq: RetryIndex;
    view: SetView;
    hit: boolean;
    wait: WaitKind;
    tid: Tracker;
    locked: WayMask;
  end;

  -- A decision in S5, and the one that left S5 a cycle ago
  Decision: record
    valid: boolean;
    req: Request;
    rq: RetryIndex;
    park: boolean;
    wait: WaitKind;
    tid: Tracker;
    writes: WayMask;
    value: SetView;
    request_lock: boolean;
    request_way: WayOpt;
    evict: boolean;
    evict_lock: LockKind;
    evict_blk: Block;
    evict_reg: Region;
    fold: boolean;
    fold_blk: Block;
    demote: boolean;
  end;

  WriteRecord: record
    way: Way;
    value: Entry;
  end;

  History: record
    valid: boolean;
    age: Age;
    value: Entry;
  end;

var
  Macro: SetView;
  WriteBuffer: record
    n: 0..NumWays;
    e: array [0..NumWays-1] of WriteRecord;
  end;
  Hist: array [Way] of History;
  Trk: array [Tracker] of TrackerEntry;
  Retry: record
    n: RetryIndex;
    e: array [0..RetryDepth-1] of RetryEntry;
  end;
  P2: Lookup;
  P3: Lookup;
  P4: Lookup;
  D5: Decision;
  Last: Decision;
  RefDir: SetView;
  Injected: BurstCount;
  SinceFirst: Elapsed;
  SinceLast: Elapsed;

-- Address helpers

function RegionOf(b: Block): Region;
begin
  return b / RegionSize;
end;

function SlotOf(b: Block): Slot;
begin
  return b % RegionSize;
end;

function SameEntry(x: Entry; y: Entry): boolean;
begin
  if x.valid != y.valid then
    return false;
  endif;
  if !x.valid then
    return true;
  endif;
  if x.fmt != y.fmt then
    return false;
  endif;
  if x.fmt = F_REGION then
    return x.reg = y.reg & x.owner = y.owner &
           forall s: Slot do x.pres[s] = y.pres[s] endforall;
  endif;
  if x.blk != y.blk | x.st != y.st then
    return false;
  endif;
  if x.st = B_EM then
    return x.owner = y.owner;
  endif;
  return forall c: Core do x.sharers[c] = y.sharers[c] endforall;
end;

-- Set lookups on a view

function TrackWay(var d: SetView; b: Block): WayOpt;
begin
  for w: Way do
    if d[w].valid then
      if d[w].fmt = F_BLOCK then
        if d[w].blk = b then
          return w;
        endif;
      else
        if d[w].reg = RegionOf(b) then
          if d[w].pres[SlotOf(b)] then
            return w;
          endif;
        endif;
      endif;
    endif;
  end;
  return NumWays;
end;

function OwnWay(var d: SetView; c: Core; r: Region): WayOpt;
begin
  for w: Way do
    if d[w].valid then
      if d[w].fmt = F_REGION then
        if d[w].reg = r & d[w].owner = c then
          return w;
        endif;
      endif;
    endif;
  end;
  return NumWays;
end;

function FirstInvalid(var d: SetView): WayOpt;
begin
  for w: Way do
    if !d[w].valid then
      return w;
    endif;
  end;
  return NumWays;
end;

function PresentCount(var d: SetView; w: Way): 0..RegionSize;
var n: 0..RegionSize;
begin
  n := 0;
  for s: Slot do
    if d[w].pres[s] then
      n := n + 1;
    endif;
  end;
  return n;
end;

function IsOwner(var d: SetView; w: WayOpt; c: Core): boolean;
begin
  if w = NumWays then
    return false;
  endif;
  if d[w].fmt = F_REGION | d[w].st = B_EM then
    return d[w].owner = c;
  endif;
  return false;
end;

function IsSharer(var d: SetView; w: WayOpt; c: Core): boolean;
begin
  if w = NumWays then
    return false;
  endif;
  if d[w].fmt = F_BLOCK then
    if d[w].st = B_S then
      return d[w].sharers[c];
    endif;
  endif;
  return false;
end;

-- Decision planning on a view and a locked-way mask

function NeedsNewWay(var d: SetView; q: Request): boolean;
var tw: WayOpt; ow: WayOpt;
begin
  if q.op = PUTX then
    return false;
  endif;
  tw := TrackWay(d, q.blk);
  ow := OwnWay(d, q.core, RegionOf(q.blk));
  if tw = NumWays then
    return ow = NumWays;
  endif;
  if IsOwner(d, tw, q.core) then
    return false;
  endif;
  if d[tw].fmt = F_REGION & PresentCount(d, tw) > 1 then
    return q.op = GETS | ow = NumWays;
  endif;
  return false;
end;

function NeedsVictim(var d: SetView; q: Request): boolean;
begin
  return NeedsNewWay(d, q) & FirstInvalid(d) = NumWays;
end;

function VictimEligible(var d: SetView; var locked: WayMask; q: Request; v: Way): boolean;
begin
  return d[v].valid & !locked[v] & v != TrackWay(d, q.blk) & v != OwnWay(d, q.core, RegionOf(q.blk));
end;

function AnyVictim(var d: SetView; var locked: WayMask; q: Request): boolean;
begin
  return exists v: Way do VictimEligible(d, locked, q, v) endexists;
end;

function FoldWay(var d: SetView; var locked: WayMask; q: Request; v: Way): WayOpt;
begin
  if !LazyMerge | d[v].fmt != F_BLOCK then
    return NumWays;
  endif;
  if d[v].st != B_EM then
    return NumWays;
  endif;
  for w: Way do
    if w != v & d[w].valid then
      if d[w].fmt = F_REGION then
        if d[w].reg = RegionOf(d[v].blk) & d[w].owner = d[v].owner & !locked[w] &
           w != TrackWay(d, q.blk) & w != OwnWay(d, q.core, RegionOf(q.blk)) then
          return w;
        endif;
      endif;
    endif;
  end;
  return NumWays;
end;

function TrackersNeeded(var d: SetView; var locked: WayMask; q: Request; v: Way): 0..2;
var n: 0..2;
begin
  n := 0;
  if q.op != PUTX then
    n := 1;
  endif;
  if NeedsVictim(d, q) then
    if FoldWay(d, locked, q, v) = NumWays then
      n := n + 1;
    endif;
  endif;
  return n;
end;

function ChoiceOk(var d: SetView; var locked: WayMask; q: Request; v: Way): boolean;
begin
  if !NeedsVictim(d, q) | !AnyVictim(d, locked, q) then
    return v = 0;
  endif;
  return VictimEligible(d, locked, q, v);
end;

-- The preferred victim when it is eligible, else the first eligible way
function PickVictim(var d: SetView; var locked: WayMask; q: Request; v: Way): Way;
begin
  if VictimEligible(d, locked, q, v) then
    return v;
  endif;
  for w: Way do
    if VictimEligible(d, locked, q, w) then
      return w;
    endif;
  end;
  return v;
end;

-- Entry writers

procedure Invalid(var e: Entry);
begin
  undefine e;
  e.valid := false;
end;

procedure RegionEntry(var e: Entry; o: Core; b: Block);
begin
  undefine e;
  e.valid := true;
  e.fmt := F_REGION;
  e.owner := o;
  e.reg := RegionOf(b);
  for s: Slot do
    e.pres[s] := false;
  end;
  e.pres[SlotOf(b)] := true;
end;

procedure OwnedBlock(var e: Entry; o: Core; b: Block);
begin
  undefine e;
  e.valid := true;
  e.fmt := F_BLOCK;
  e.blk := b;
  e.st := B_EM;
  e.owner := o;
end;

procedure SharedPair(var e: Entry; o: Core; r: Core; b: Block);
begin
  undefine e;
  e.valid := true;
  e.fmt := F_BLOCK;
  e.blk := b;
  e.st := B_S;
  for x: Core do
    e.sharers[x] := (x = o | x = r);
  end;
end;

procedure ClearBit(var e: Entry; b: Block);
var any: boolean;
begin
  e.pres[SlotOf(b)] := false;
  any := false;
  for s: Slot do
    if e.pres[s] then
      any := true;
    endif;
  end;
  if !any then
    Invalid(e);
  endif;
end;

-- Decide one request on a view. The view is updated in place, d collects the
-- ways written and the locks that S5 creates.
procedure Decide(var view: SetView; var locked: WayMask; q: Request; v: Way; var d: Decision);
var
  tw: WayOpt;
  ow: WayOpt;
  fw: WayOpt;
  fi: WayOpt;
  w: Way;
  o: Core;
  b: Block;
  c: Core;
  any: boolean;
begin
  b := q.blk;
  c := q.core;
  tw := TrackWay(view, b);
  ow := OwnWay(view, c, RegionOf(b));

  -- Way for a new entry, evicting or folding a victim when the set is full
  fi := NumWays;
  if NeedsNewWay(view, q) then
    fi := FirstInvalid(view);
    if fi = NumWays then
      fw := FoldWay(view, locked, q, v);
      if fw != NumWays then
        d.fold := true;
        d.fold_blk := view[v].blk;
        view[fw].pres[SlotOf(view[v].blk)] := true;
        d.writes[fw] := true;
      else
        d.evict := true;
        if view[v].fmt = F_BLOCK then
          d.evict_lock := L_BLOCK;
          d.evict_blk := view[v].blk;
        else
          d.evict_lock := L_REGION;
          d.evict_reg := view[v].reg;
        endif;
      endif;
      Invalid(view[v]);
      d.writes[v] := true;
      fi := v;
    endif;
  endif;

  switch q.op

  case GETS, GETM:
    d.request_lock := true;
    if IsOwner(view, tw, c) then
      d.request_way := tw;
    elsif tw = NumWays then
      if ow != NumWays then
        view[ow].pres[SlotOf(b)] := true;
        w := ow;
      else
        w := fi;
        RegionEntry(view[w], c, b);
      endif;
      d.writes[w] := true;
      d.request_way := w;
    elsif view[tw].fmt = F_BLOCK & view[tw].st = B_S then
      if q.op = GETS then
        view[tw].sharers[c] := true;
      else
        OwnedBlock(view[tw], c, b);
      endif;
      d.writes[tw] := true;
      d.request_way := tw;
    else
      o := view[tw].owner;
      if q.op = GETS then
        if view[tw].fmt = F_BLOCK then
          SharedPair(view[tw], o, c, b);
          w := tw;
        else
          d.demote := true;
          ClearBit(view[tw], b);
          d.writes[tw] := true;
          if !view[tw].valid then
            w := tw;
          else
            w := fi;
          endif;
          SharedPair(view[w], o, c, b);
        endif;
      else
        if view[tw].fmt = F_BLOCK then
          if ow != NumWays then
            Invalid(view[tw]);
            d.writes[tw] := true;
            view[ow].pres[SlotOf(b)] := true;
            w := ow;
          else
            RegionEntry(view[tw], c, b);
            w := tw;
          endif;
        else
          ClearBit(view[tw], b);
          d.writes[tw] := true;
          if ow != NumWays then
            view[ow].pres[SlotOf(b)] := true;
            w := ow;
          elsif !view[tw].valid then
            w := tw;
            RegionEntry(view[w], c, b);
          else
            w := fi;
            RegionEntry(view[w], c, b);
          endif;
        endif;
      endif;
      d.writes[w] := true;
      d.request_way := w;
    endif;

  case PUTX:
    if IsSharer(view, tw, c) then
      view[tw].sharers[c] := false;
      any := false;
      for x: Core do
        if view[tw].sharers[x] then
          any := true;
        endif;
      end;
      if !any then
        Invalid(view[tw]);
      endif;
      d.writes[tw] := true;
    elsif IsOwner(view, tw, c) then
      if view[tw].fmt = F_BLOCK then
        Invalid(view[tw]);
      else
        ClearBit(view[tw], b);
      endif;
      d.writes[tw] := true;
    endif;
  endswitch;

  for x: Way do
    if d.writes[x] then
      d.value[x] := view[x];
    endif;
  end;
end;

procedure EmptyDecision(var d: Decision);
begin
  undefine d;
  d.valid := false;
end;

procedure StartDecision(var d: Decision; q: Request; rq: RetryIndex);
begin
  undefine d;
  d.valid := true;
  d.req := q;
  d.rq := rq;
  d.park := false;
  d.request_lock := false;
  d.request_way := NumWays;
  d.evict := false;
  d.fold := false;
  d.demote := false;
  for w: Way do
    d.writes[w] := false;
  end;
end;

procedure EmptyLookup(var l: Lookup);
begin
  undefine l;
  l.valid := false;
end;

-- Locks held by trackers

function LockHits(t: Tracker; b: Block): boolean;
begin
  if !Trk[t].active then
    return false;
  endif;
  if Trk[t].lock = L_REGION then
    return Trk[t].reg = RegionOf(b);
  endif;
  return Trk[t].blk = b;
end;

function ActiveTrackers(): 0..NumTrackers;
var n: 0..NumTrackers;
begin
  n := 0;
  for t: Tracker do
    if Trk[t].active then
      n := n + 1;
    endif;
  end;
  return n;
end;

-- Count the trackers that the decision in S5 takes in this cycle as used, or two
-- lookups a cycle apart can both claim the last free tracker.
function FreeAtS4(): 0..NumTrackers;
var n: 0..NumTrackers;
begin
  n := NumTrackers - ActiveTrackers();
  if D5.valid & !D5.park then
    if D5.request_lock then
      if n > 0 then n := n - 1; endif;
    endif;
    if D5.evict then
      if n > 0 then n := n - 1; endif;
    endif;
  endif;
  return n;
end;

function InFlight(): 0..4;
var n: 0..4;
begin
  n := 0;
  if P2.valid then n := n + 1; endif;
  if P3.valid then n := n + 1; endif;
  if P4.valid then n := n + 1; endif;
  if D5.valid then n := n + 1; endif;
  return n;
end;

function OldestReady(): RetryIndex;
begin
  for i: 0..RetryDepth-1 do
    if i < Retry.n then
      if Retry.e[i].wait = W_READY then
        return i;
      endif;
    endif;
  end;
  return RetryDepth;
end;

function Idle(): boolean;
begin
  return ActiveTrackers() = 0 & !P2.valid & !P3.valid & !P4.valid & !D5.valid & Retry.n = 0 & WriteBuffer.n = 0 &
         forall w: Way do !Hist[w].valid endforall;
end;

-- A burst is two requests at a gap of one to four cycles, or three requests
-- within a span of four cycles
function BurstOpen(): boolean;
begin
  if Injected = 0 then
    return true;
  endif;
  if Injected = 1 then
    return SinceLast >= 1 & SinceLast <= MaxGap;
  endif;
  if Injected = 2 then
    return SinceFirst <= MaxSpan;
  endif;
  return false;
end;

procedure BurstTick(injected_now: boolean);
begin
  if injected_now then
    if Injected = 0 then
      SinceFirst := 0;
    endif;
    Injected := Injected + 1;
    SinceLast := 0;
  endif;
  if Injected > 0 & Injected < BurstLength then
    if SinceLast <= MaxGap then
      SinceLast := SinceLast + 1;
    endif;
    if SinceFirst <= MaxGap then
      SinceFirst := SinceFirst + 1;
    endif;
    if !BurstOpen() then
      Injected := BurstLength;
    endif;
  endif;
  if Injected = BurstLength then
    undefine SinceFirst;
    undefine SinceLast;
  endif;
end;

function MakeRequest(c: Core; o: Op; b: Block): Request;
var q: Request;
begin
  q.core := c;
  q.op := o;
  q.blk := b;
  return q;
end;

-- Requests a core can send, judged on the atomic directory when it is issued.
-- A Put comes from a recorded holder and a Get from a core that holds nothing.
-- A GetM from a sharer writes its entry exactly as a GetM from another core.
function Legal(q: Request): boolean;
var tw: WayOpt; holds: boolean;
begin
  tw := TrackWay(RefDir, q.blk);
  holds := IsSharer(RefDir, tw, q.core) | IsOwner(RefDir, tw, q.core);
  if q.op = PUTX then
    return holds;
  endif;
  return !holds;
end;

-- Issue hold for new requests
function MayIssueNew(): boolean;
begin
  if OldestReady() != RetryDepth then
    return false;
  endif;
  if Retry.n > 0 then
    if Retry.e[0].wait = W_FREE then
      return false;
    endif;
  endif;
  if RetryDepth - Retry.n < InFlight() + 1 then
    return false;
  endif;
  if WriteSlots - WriteBuffer.n < InFlight() + 1 then
    return false;
  endif;
  return BurstOpen();
end;

-- Reference checks at S4

-- A lock that an atomic directory would see for this request
function RefLocked(q: Request): boolean;
begin
  if exists t: Tracker do LockHits(t, q.blk) endexists then
    return true;
  endif;
  if D5.valid & !D5.park then
    if D5.request_lock & D5.req.blk = q.blk then
      return true;
    endif;
    if D5.evict then
      if D5.evict_lock = L_BLOCK then
        return D5.evict_blk = q.blk;
      else
        return D5.evict_reg = RegionOf(q.blk);
      endif;
    endif;
  endif;
  return false;
end;

-- An older request for the same block still undecided
function RefOlderWaiting(q: Request; rq: RetryIndex): boolean;
var limit: RetryIndex;
begin
  if rq = RetryDepth then
    limit := Retry.n;
    if D5.valid & D5.park & D5.rq = RetryDepth & D5.req.blk = q.blk then
      return true;
    endif;
  else
    limit := rq;
  endif;
  for i: 0..RetryDepth-1 do
    if i < limit & i < Retry.n then
      if Retry.e[i].req.blk = q.blk then
        return true;
      endif;
    endif;
  end;
  return false;
end;

function RefWayLocked(w: Way): boolean;
begin
  if exists t: Tracker do Trk[t].active & Trk[t].way = w endexists then
    return true;
  endif;
  return D5.valid & !D5.park & D5.request_way = w;
end;

-- Mark a younger lookup as a conflict
procedure Mark(var l: Lookup; kind: WaitKind; t: Tracker);
begin
  if l.valid & !l.hit then
    l.hit := true;
    l.wait := kind;
    undefine l.tid;
    if kind = W_TRACKER then
      l.tid := t;
    endif;
  endif;
end;

procedure MarkOn(var l: Lookup; t: Tracker);
begin
  Mark(l, W_TRACKER, t);
end;

procedure MarkFor(var l: Lookup; kind: WaitKind);
var t: Tracker;
begin
  if l.valid & !l.hit then
    l.hit := true;
    l.wait := kind;
    undefine l.tid;
  endif;
end;

procedure MarkLike(var l: Lookup; kind: WaitKind; var tid: Tracker);
begin
  if l.valid & !l.hit then
    l.hit := true;
    l.wait := kind;
    undefine l.tid;
    if kind = W_TRACKER then
      l.tid := tid;
    endif;
  endif;
end;

-- Retry queue updates

procedure RetryFree(i: RetryIndex);
begin
  for j: 0..RetryDepth-2 do
    if j >= i & j + 1 < Retry.n then
      Retry.e[j] := Retry.e[j + 1];
    endif;
  end;
  Retry.n := Retry.n - 1;
  undefine Retry.e[Retry.n];
end;

procedure RetryPark(var d: Decision);
var i: RetryIndex;
begin
  if d.rq = RetryDepth then
    assert Retry.n < RetryDepth "retry queue overflow";
    i := Retry.n;
    Retry.e[i].req := d.req;
    Retry.n := Retry.n + 1;
  else
    i := d.rq;
  endif;
  Retry.e[i].wait := d.wait;
  undefine Retry.e[i].tid;
  if d.wait = W_TRACKER then
    if Trk[d.tid].active then
      Retry.e[i].tid := d.tid;
    else
      Retry.e[i].wait := W_READY;
    endif;
  elsif d.wait = W_SET | d.wait = W_FREE then
    if ActiveTrackers() = 0 then
      Retry.e[i].wait := W_READY;
    endif;
  endif;
end;

-- Search at S2: locks, locked ways and older retry entries as sampled now,
-- added to what the broadcast of this cycle marked
procedure Search(var l: Lookup);
var limit: RetryIndex;
begin
  for w: Way do
    if exists t: Tracker do Trk[t].active & Trk[t].way = w endexists then
      l.locked[w] := true;
    endif;
  end;
  for t: Tracker do
    if LockHits(t, l.req.blk) then
      MarkOn(l, t);
    endif;
  end;
  if l.rq = RetryDepth then
    limit := Retry.n;
  else
    limit := l.rq;
  endif;
  for i: 0..RetryDepth-1 do
    if i < limit & i < Retry.n then
      if RegionOf(Retry.e[i].req.blk) = RegionOf(l.req.blk) then
        if Retry.e[i].wait = W_TRACKER then
          MarkOn(l, Retry.e[i].tid);
        elsif Retry.e[i].wait = W_ISSUED then
          MarkFor(l, W_READY);
        else
          MarkFor(l, Retry.e[i].wait);
        endif;
      endif;
    endif;
  end;
end;

-- One clock cycle

procedure Cycle(inject: boolean; q: Request; choice: Way);
var
  next: Decision;
  issued: Lookup;
  reads: boolean;
  t: Tracker;
  te: Tracker;
  found: boolean;
  r: WriteRecord;
  merged: boolean;
  rq: RetryIndex;
  v: Way;
  marked: boolean;
begin
  v := choice;
  EmptyDecision(next);
  EmptyLookup(issued);

  -- S5 trackers for the decision, taken from the pool as it stands
  undefine t;
  undefine te;
  if D5.valid & !D5.park then
    found := false;
    if D5.request_lock then
      for x: Tracker do
        if !found & !Trk[x].active then
          t := x;
          found := true;
        endif;
      end;
      assert found "tracker pool overdrawn";
    endif;
    if D5.evict then
      found := false;
      for x: Tracker do
        if !found & !Trk[x].active & (!D5.request_lock | x != t) then
          te := x;
          found := true;
        endif;
      end;
      assert found "tracker pool overdrawn by an eviction";
    endif;
  endif;

  -- S5 lock broadcast to S2, S3 and S4
  marked := (P2.valid & P2.hit) | (P3.valid & P3.hit) | (P4.valid & P4.hit);
  if D5.valid & D5.park then
    if P2.valid & RegionOf(P2.req.blk) = RegionOf(D5.req.blk) then
      MarkLike(P2, D5.wait, D5.tid);
    endif;
    if P3.valid & RegionOf(P3.req.blk) = RegionOf(D5.req.blk) then
      MarkLike(P3, D5.wait, D5.tid);
    endif;
    if P4.valid & RegionOf(P4.req.blk) = RegionOf(D5.req.blk) then
      MarkLike(P4, D5.wait, D5.tid);
    endif;
  elsif D5.valid then
    if D5.request_lock then
      if P2.valid & P2.req.blk = D5.req.blk then MarkOn(P2, t); endif;
      if P3.valid & P3.req.blk = D5.req.blk then MarkOn(P3, t); endif;
      if P4.valid & P4.req.blk = D5.req.blk then MarkOn(P4, t); endif;
      if D5.request_way != NumWays then
        if P2.valid then P2.locked[D5.request_way] := true; endif;
        if P3.valid then P3.locked[D5.request_way] := true; endif;
        if P4.valid then P4.locked[D5.request_way] := true; endif;
      endif;
    endif;
    if D5.evict then
      if D5.evict_lock = L_BLOCK then
        if P2.valid & P2.req.blk = D5.evict_blk then MarkOn(P2, te); endif;
        if P3.valid & P3.req.blk = D5.evict_blk then MarkOn(P3, te); endif;
        if P4.valid & P4.req.blk = D5.evict_blk then MarkOn(P4, te); endif;
      else
        if P2.valid & RegionOf(P2.req.blk) = D5.evict_reg then MarkOn(P2, te); endif;
        if P3.valid & RegionOf(P3.req.blk) = D5.evict_reg then MarkOn(P3, te); endif;
        if P4.valid & RegionOf(P4.req.blk) = D5.evict_reg then MarkOn(P4, te); endif;
      endif;
    endif;
  endif;

  cover "lock broadcast marks a younger lookup"
    !marked & ((P2.valid & P2.hit) | (P3.valid & P3.hit) | (P4.valid & P4.hit));
  cover "allocation broadcast locks the way of a younger lookup"
    D5.valid & !D5.park & D5.request_way != NumWays & (P2.valid | P3.valid | P4.valid);

  -- S4 bypass of the decisions in S5 and just out of S5
  if P4.valid then
    for w: Way do
      if D5.valid & !D5.park & D5.writes[w] then
        cover "S4 takes a changed entry from the decision in S5" !SameEntry(P4.view[w], D5.value[w]);
        cover "S4 takes the younger of two decisions for one way"
          Last.valid & !Last.park & Last.writes[w];
        P4.view[w] := D5.value[w];
      elsif Last.valid & !Last.park & Last.writes[w] then
        cover "S4 takes a changed entry from the decision out of S5" !SameEntry(P4.view[w], Last.value[w]);
        P4.view[w] := Last.value[w];
      endif;
    end;

    -- Victim collision with the decision in S5
    marked := P4.hit;
    if D5.valid & !D5.park then
      if D5.evict then
        if (D5.evict_lock = L_BLOCK & D5.evict_blk = P4.req.blk) |
           (D5.evict_lock = L_REGION & D5.evict_reg = RegionOf(P4.req.blk)) then
          MarkOn(P4, te);
        endif;
      endif;
      if D5.fold & D5.fold_blk = P4.req.blk then
        MarkFor(P4, W_READY);
      endif;
      if D5.demote & D5.req.blk = P4.req.blk then
        MarkOn(P4, t);
      endif;
    endif;
    cover "victim collision parks a lookup" !marked & P4.hit;

    -- Compare with the atomic directory. A lookup that parks on a lock uses no
    -- entry, so only the others must see the set as it is.
    if !P4.hit then
      for w: Way do
        assert SameEntry(P4.view[w], RefDir[w]) "decision sees a set that differs from the atomic directory";
      end;
    endif;
    if RefLocked(P4.req) then
      assert P4.hit "lock missed";
    endif;
    if RefOlderWaiting(P4.req, P4.rq) then
      assert P4.hit "request passed an older request for its block";
    endif;

    -- S4 decision
    StartDecision(next, P4.req, P4.rq);
    if P4.hit then
      next.park := true;
      next.wait := P4.wait;
      if P4.wait = W_TRACKER then
        next.tid := P4.tid;
      endif;
      cover "lookup parked on a lock" true;
    elsif NeedsVictim(P4.view, P4.req) & !AnyVictim(P4.view, P4.locked, P4.req) then
      next.park := true;
      next.wait := W_SET;
      cover "every way locked" true;
    elsif TrackersNeeded(P4.view, P4.locked, P4.req, PickVictim(P4.view, P4.locked, P4.req, v)) >
          FreeAtS4() then
      next.park := true;
      next.wait := W_FREE;
      cover "too few trackers" true;
    else
      v := PickVictim(P4.view, P4.locked, P4.req, v);
      if NeedsVictim(P4.view, P4.req) then
        assert !RefWayLocked(v) "way of an older decision chosen as a victim";
      endif;
      Decide(P4.view, P4.locked, P4.req, v, next);
      for w: Way do
        if next.writes[w] then
          RefDir[w] := next.value[w];
        endif;
      end;
      cover "decision of a retried request" next.rq != RetryDepth;
      cover "decision with an eviction" next.evict;
      cover "decision with a fold" next.fold;
      cover "decision with a demotion" next.demote;
    endif;
  endif;

  -- S3 patch from the write buffer and its history
  if P3.valid then
    for w: Way do
      if Hist[w].valid then
        cover "S3 takes a changed entry from the history" !SameEntry(P3.view[w], Hist[w].value);
        P3.view[w] := Hist[w].value;
      endif;
    end;
    for i: 0..NumWays-1 do
      if i < WriteBuffer.n then
        cover "S3 takes a changed entry from the write buffer"
          !SameEntry(P3.view[WriteBuffer.e[i].way], WriteBuffer.e[i].value);
        P3.view[WriteBuffer.e[i].way] := WriteBuffer.e[i].value;
      endif;
    end;
  endif;

  -- S2 tracker and retry-queue search
  if P2.valid then
    Search(P2);
  endif;

  -- S1 issue, oldest ready retry first
  reads := false;
  rq := OldestReady();
  if rq != RetryDepth then
    issued.valid := true;
    issued.req := Retry.e[rq].req;
    issued.rq := rq;
    Retry.e[rq].wait := W_ISSUED;
    reads := true;
  elsif inject & MayIssueNew() then
    issued.valid := true;
    issued.req := q;
    issued.rq := RetryDepth;
    reads := true;
  endif;
  if reads then
    issued.view := Macro;
    issued.hit := false;
    for w: Way do
      issued.locked[w] := false;
    end;
  endif;

  -- Burst pacing
  BurstTick(issued.valid & issued.rq = RetryDepth);

  -- End of cycle: history ages, then one buffered write drains when the bank is not read
  for w: Way do
    if Hist[w].valid then
      if Hist[w].age + 1 = HistoryCycles then
        undefine Hist[w];
        Hist[w].valid := false;
      else
        Hist[w].age := Hist[w].age + 1;
      endif;
    endif;
  end;
  if !reads & WriteBuffer.n > 0 then
    r := WriteBuffer.e[0];
    Macro[r.way] := r.value;
    undefine Hist[r.way];
    Hist[r.way].valid := true;
    Hist[r.way].age := 0;
    Hist[r.way].value := r.value;
    for i: 0..NumWays-2 do
      if i + 1 < WriteBuffer.n then
        WriteBuffer.e[i] := WriteBuffer.e[i + 1];
      endif;
    end;
    WriteBuffer.n := WriteBuffer.n - 1;
    undefine WriteBuffer.e[WriteBuffer.n];
  endif;

  -- End of cycle: S5 captures its record, trackers and retry-queue change
  for tr: Tracker do
    Trk[tr].fresh := false;
  end;
  if D5.valid then
    if D5.park then
      RetryPark(D5);
    else
      for w: Way do
        if D5.writes[w] then
          merged := false;
          for i: 0..NumWays-1 do
            if i < WriteBuffer.n then
              if WriteBuffer.e[i].way = w then
                WriteBuffer.e[i].value := D5.value[w];
                merged := true;
              endif;
            endif;
          end;
          if !merged then
            assert WriteBuffer.n < NumWays "write buffer overflow";
            WriteBuffer.e[WriteBuffer.n].way := w;
            WriteBuffer.e[WriteBuffer.n].value := D5.value[w];
            WriteBuffer.n := WriteBuffer.n + 1;
          endif;
        endif;
      end;
      if D5.request_lock then
        undefine Trk[t];
        Trk[t].active := true;
        Trk[t].fresh := true;
        Trk[t].lock := L_BLOCK;
        Trk[t].blk := D5.req.blk;
        Trk[t].way := D5.request_way;
      endif;
      if D5.evict then
        undefine Trk[te];
        Trk[te].active := true;
        Trk[te].fresh := true;
        Trk[te].lock := D5.evict_lock;
        Trk[te].way := NumWays;
        if D5.evict_lock = L_BLOCK then
          Trk[te].blk := D5.evict_blk;
        else
          Trk[te].reg := D5.evict_reg;
        endif;
      endif;
      if D5.rq != RetryDepth then
        RetryFree(D5.rq);
        if P2.valid & P2.rq != RetryDepth & P2.rq > D5.rq then P2.rq := P2.rq - 1; endif;
        if P3.valid & P3.rq != RetryDepth & P3.rq > D5.rq then P3.rq := P3.rq - 1; endif;
        if P4.valid & P4.rq != RetryDepth & P4.rq > D5.rq then P4.rq := P4.rq - 1; endif;
        if next.valid & next.rq != RetryDepth & next.rq > D5.rq then next.rq := next.rq - 1; endif;
        if issued.valid & issued.rq != RetryDepth & issued.rq > D5.rq then
          issued.rq := issued.rq - 1;
        endif;
      endif;
    endif;
  endif;

  -- Advance the stages
  Last := D5;
  D5 := next;
  P4 := P3;
  P3 := P2;
  P2 := issued;
  if Idle() then
    Injected := 0;
    undefine SinceFirst;
    undefine SinceLast;
  endif;
end;

-- Retire a tracker, waking what waits on it

procedure Retire(t: Tracker);
begin
  undefine Trk[t];
  Trk[t].active := false;
  Trk[t].fresh := false;
  for i: 0..RetryDepth-1 do
    if i < Retry.n then
      if Retry.e[i].wait = W_SET | Retry.e[i].wait = W_FREE then
        Retry.e[i].wait := W_READY;
      elsif Retry.e[i].wait = W_TRACKER then
        if Retry.e[i].tid = t then
          Retry.e[i].wait := W_READY;
          undefine Retry.e[i].tid;
        endif;
      endif;
    endif;
  end;
end;

-- Initial state, after the reset walk

startstate
begin
  for w: Way do
    Invalid(Macro[w]);
    Invalid(RefDir[w]);
    undefine Hist[w];
    Hist[w].valid := false;
  end;
  undefine WriteBuffer;
  WriteBuffer.n := 0;
  for t: Tracker do
    undefine Trk[t];
    Trk[t].active := false;
    Trk[t].fresh := false;
  end;
  undefine Retry;
  Retry.n := 0;
  EmptyLookup(P2);
  EmptyLookup(P3);
  EmptyLookup(P4);
  EmptyDecision(D5);
  EmptyDecision(Last);
  Injected := 0;
  undefine SinceFirst;
  undefine SinceLast;
end;

-- A cycle that issues a new request, when allowed

ruleset c: Core; o: Op; b: Block; v: Way do
  rule "cycle with a new request"
    MayIssueNew() & (v = 0 | P4.valid) & Legal(MakeRequest(c, o, b))
  ==>
  var q: Request;
  begin
    q.core := c;
    q.op := o;
    q.blk := b;
    Cycle(true, q, v);
  end;
end;

-- A cycle without a new request
ruleset v: Way do
  rule "cycle"
    !Idle() & (v = 0 | P4.valid)
  ==>
  var q: Request;
  begin
    undefine q;
    Cycle(false, q, v);
  end;
end;

-- Trackers retire only while no lookup is in flight. A retirement in flight can
-- only remove a conflict that a lookup sampled, which then parks ready at once.
ruleset t: Tracker do
  rule "retire tracker"
    Trk[t].active & !Trk[t].fresh & !P2.valid & !P3.valid & !P4.valid & !D5.valid
  ==>
  begin
    Retire(t);
  end;
end;

-- Build a starting set while the pipeline is empty, one atomic decision at a time
function LockedWays(): WayMask;
var m: WayMask;
begin
  for w: Way do
    m[w] := exists t: Tracker do Trk[t].active & Trk[t].way = w endexists;
  end;
  return m;
end;

function WarmOk(q: Request; v: Way): boolean;
var locked: WayMask;
begin
  locked := LockedWays();
  if exists t: Tracker do LockHits(t, q.blk) endexists then
    return false;
  endif;
  if !ChoiceOk(Macro, locked, q, v) then
    return false;
  endif;
  if NeedsVictim(Macro, q) & !AnyVictim(Macro, locked, q) then
    return false;
  endif;
  return TrackersNeeded(Macro, locked, q, v) <= NumTrackers - ActiveTrackers();
end;

ruleset c: Core; o: Op; b: Block; v: Way do
  rule "atomic decision while idle"
    Idle() & Legal(MakeRequest(c, o, b)) & WarmOk(MakeRequest(c, o, b), v)
  ==>
  var q: Request; d: Decision; locked: WayMask;
  begin
    q := MakeRequest(c, o, b);
    locked := LockedWays();
    StartDecision(d, q, RetryDepth);
    Decide(Macro, locked, q, v, d);
    RefDir := Macro;
  end;
end;

-- Invariants

invariant "set and write buffer agree with the atomic directory when idle"
  Idle() -> forall w: Way do SameEntry(Macro[w], RefDir[w]) endforall;

invariant "no two trackers lock one block"
  forall t: Tracker do
    forall u: Tracker do
      t != u & Trk[t].active & Trk[u].active & Trk[t].lock = L_BLOCK & Trk[u].lock = L_BLOCK ->
        Trk[t].blk != Trk[u].blk
    endforall
  endforall;
