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
    block: Block;
  end;

  Entry: record
    valid: boolean;
    format: Format;
    block: Block;
    state: BlockState;
    sharers: array [Core] of boolean;
    owner: Core;
    region: Region;
    presence: array [Slot] of boolean;
  end;

  SetView: array [Way] of Entry;
  WayMask: array [Way] of boolean;

  -- Trackers hold locks only and retire freely in place of acknowledgements
  TrackerEntry: record
    active: boolean;
    fresh: boolean;
    lock: LockKind;
    block: Block;
    region: Region;
    way: WayOpt;
  end;

  RetryEntry: record
    request: Request;
    wait: WaitKind;
    tracker: Tracker;
  end;

  -- A lookup in S2 to S4
  Lookup: record
    valid: boolean;
    request: Request;
    retry_slot: RetryIndex;
    view: SetView;
    conflict: boolean;
    wait: WaitKind;
    tracker: Tracker;
    locked: WayMask;
  end;

  -- A decision in S5, and the one that left S5 a cycle ago
  Decision: record
    valid: boolean;
    request: Request;
    retry_slot: RetryIndex;
    park: boolean;
    wait: WaitKind;
    tracker: Tracker;
    writes: WayMask;
    value: SetView;
    request_lock: boolean;
    request_way: WayOpt;
    evict: boolean;
    evict_lock: LockKind;
    evict_block: Block;
    evict_region: Region;
    fold: boolean;
    fold_block: Block;
    demote: boolean;
  end;

  WriteRecord: record
    way: Way;
    value: Entry;
  end;

  HistoryRecord: record
    valid: boolean;
    age: Age;
    value: Entry;
  end;

var
  Macro: SetView;
  WriteBuffer: record
    count: 0..NumWays;
    entries: array [0..NumWays-1] of WriteRecord;
  end;
  History: array [Way] of HistoryRecord;
  Trackers: array [Tracker] of TrackerEntry;
  Retry: record
    count: RetryIndex;
    entries: array [0..RetryDepth-1] of RetryEntry;
  end;
  P2: Lookup;
  P3: Lookup;
  P4: Lookup;
  D5: Decision;
  Last: Decision;
  Reference: SetView;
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
  if x.format != y.format then
    return false;
  endif;
  if x.format = F_REGION then
    return x.region = y.region & x.owner = y.owner &
           forall s: Slot do x.presence[s] = y.presence[s] endforall;
  endif;
  if x.block != y.block | x.state != y.state then
    return false;
  endif;
  if x.state = B_EM then
    return x.owner = y.owner;
  endif;
  return forall c: Core do x.sharers[c] = y.sharers[c] endforall;
end;

-- Set lookups on a view

function TrackWay(var d: SetView; b: Block): WayOpt;
begin
  for w: Way do
    if d[w].valid then
      if d[w].format = F_BLOCK then
        if d[w].block = b then
          return w;
        endif;
      else
        if d[w].region = RegionOf(b) then
          if d[w].presence[SlotOf(b)] then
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
      if d[w].format = F_REGION then
        if d[w].region = r & d[w].owner = c then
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
    if d[w].presence[s] then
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
  if d[w].format = F_REGION | d[w].state = B_EM then
    return d[w].owner = c;
  endif;
  return false;
end;

function IsSharer(var d: SetView; w: WayOpt; c: Core): boolean;
begin
  if w = NumWays then
    return false;
  endif;
  if d[w].format = F_BLOCK then
    if d[w].state = B_S then
      return d[w].sharers[c];
    endif;
  endif;
  return false;
end;

-- Decision planning on a view and a locked-way mask

function NeedsNewWay(var d: SetView; q: Request): boolean;
var hit_way: WayOpt; own_way: WayOpt;
begin
  if q.op = PUTX then
    return false;
  endif;
  hit_way := TrackWay(d, q.block);
  own_way := OwnWay(d, q.core, RegionOf(q.block));
  if hit_way = NumWays then
    return own_way = NumWays;
  endif;
  if IsOwner(d, hit_way, q.core) then
    return false;
  endif;
  if d[hit_way].format = F_REGION & PresentCount(d, hit_way) > 1 then
    return q.op = GETS | own_way = NumWays;
  endif;
  return false;
end;

function NeedsVictim(var d: SetView; q: Request): boolean;
begin
  return NeedsNewWay(d, q) & FirstInvalid(d) = NumWays;
end;

function VictimEligible(var d: SetView; var locked: WayMask; q: Request; v: Way): boolean;
begin
  return d[v].valid & !locked[v] & v != TrackWay(d, q.block) &
         v != OwnWay(d, q.core, RegionOf(q.block));
end;

function AnyVictim(var d: SetView; var locked: WayMask; q: Request): boolean;
begin
  return exists v: Way do VictimEligible(d, locked, q, v) endexists;
end;

function FoldWay(var d: SetView; var locked: WayMask; q: Request; v: Way): WayOpt;
begin
  if !LazyMerge | d[v].format != F_BLOCK then
    return NumWays;
  endif;
  if d[v].state != B_EM then
    return NumWays;
  endif;
  for w: Way do
    if w != v & d[w].valid then
      if d[w].format = F_REGION then
        if d[w].region = RegionOf(d[v].block) & d[w].owner = d[v].owner & !locked[w] &
           w != TrackWay(d, q.block) & w != OwnWay(d, q.core, RegionOf(q.block)) then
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
  e.format := F_REGION;
  e.owner := o;
  e.region := RegionOf(b);
  for s: Slot do
    e.presence[s] := false;
  end;
  e.presence[SlotOf(b)] := true;
end;

procedure OwnedBlock(var e: Entry; o: Core; b: Block);
begin
  undefine e;
  e.valid := true;
  e.format := F_BLOCK;
  e.block := b;
  e.state := B_EM;
  e.owner := o;
end;

procedure SharedPair(var e: Entry; o: Core; r: Core; b: Block);
begin
  undefine e;
  e.valid := true;
  e.format := F_BLOCK;
  e.block := b;
  e.state := B_S;
  for x: Core do
    e.sharers[x] := (x = o | x = r);
  end;
end;

procedure ClearBit(var e: Entry; b: Block);
var remaining: boolean;
begin
  e.presence[SlotOf(b)] := false;
  remaining := false;
  for s: Slot do
    if e.presence[s] then
      remaining := true;
    endif;
  end;
  if !remaining then
    Invalid(e);
  endif;
end;

-- Decide one request on a view. The view is updated in place, d collects the
-- ways written and the locks that S5 creates.
procedure Decide(var view: SetView; var locked: WayMask; q: Request; v: Way; var d: Decision);
var
  hit_way: WayOpt;
  own_way: WayOpt;
  fold_way: WayOpt;
  free_way: WayOpt;
  w: Way;
  o: Core;
  b: Block;
  c: Core;
  remaining: boolean;
begin
  b := q.block;
  c := q.core;
  hit_way := TrackWay(view, b);
  own_way := OwnWay(view, c, RegionOf(b));

  -- Way for a new entry, evicting or folding a victim when the set is full
  free_way := NumWays;
  if NeedsNewWay(view, q) then
    free_way := FirstInvalid(view);
    if free_way = NumWays then
      fold_way := FoldWay(view, locked, q, v);
      if fold_way != NumWays then
        d.fold := true;
        d.fold_block := view[v].block;
        view[fold_way].presence[SlotOf(view[v].block)] := true;
        d.writes[fold_way] := true;
      else
        d.evict := true;
        if view[v].format = F_BLOCK then
          d.evict_lock := L_BLOCK;
          d.evict_block := view[v].block;
        else
          d.evict_lock := L_REGION;
          d.evict_region := view[v].region;
        endif;
      endif;
      Invalid(view[v]);
      d.writes[v] := true;
      free_way := v;
    endif;
  endif;

  switch q.op

  case GETS, GETM:
    d.request_lock := true;
    if IsOwner(view, hit_way, c) then
      d.request_way := hit_way;
    elsif hit_way = NumWays then
      if own_way != NumWays then
        view[own_way].presence[SlotOf(b)] := true;
        w := own_way;
      else
        w := free_way;
        RegionEntry(view[w], c, b);
      endif;
      d.writes[w] := true;
      d.request_way := w;
    elsif view[hit_way].format = F_BLOCK & view[hit_way].state = B_S then
      if q.op = GETS then
        view[hit_way].sharers[c] := true;
      else
        OwnedBlock(view[hit_way], c, b);
      endif;
      d.writes[hit_way] := true;
      d.request_way := hit_way;
    else
      o := view[hit_way].owner;
      if q.op = GETS then
        if view[hit_way].format = F_BLOCK then
          SharedPair(view[hit_way], o, c, b);
          w := hit_way;
        else
          d.demote := true;
          ClearBit(view[hit_way], b);
          d.writes[hit_way] := true;
          if !view[hit_way].valid then
            w := hit_way;
          else
            w := free_way;
          endif;
          SharedPair(view[w], o, c, b);
        endif;
      else
        if view[hit_way].format = F_BLOCK then
          if own_way != NumWays then
            Invalid(view[hit_way]);
            d.writes[hit_way] := true;
            view[own_way].presence[SlotOf(b)] := true;
            w := own_way;
          else
            RegionEntry(view[hit_way], c, b);
            w := hit_way;
          endif;
        else
          ClearBit(view[hit_way], b);
          d.writes[hit_way] := true;
          if own_way != NumWays then
            view[own_way].presence[SlotOf(b)] := true;
            w := own_way;
          elsif !view[hit_way].valid then
            w := hit_way;
            RegionEntry(view[w], c, b);
          else
            w := free_way;
            RegionEntry(view[w], c, b);
          endif;
        endif;
      endif;
      d.writes[w] := true;
      d.request_way := w;
    endif;

  case PUTX:
    if IsSharer(view, hit_way, c) then
      view[hit_way].sharers[c] := false;
      remaining := false;
      for x: Core do
        if view[hit_way].sharers[x] then
          remaining := true;
        endif;
      end;
      if !remaining then
        Invalid(view[hit_way]);
      endif;
      d.writes[hit_way] := true;
    elsif IsOwner(view, hit_way, c) then
      if view[hit_way].format = F_BLOCK then
        Invalid(view[hit_way]);
      else
        ClearBit(view[hit_way], b);
      endif;
      d.writes[hit_way] := true;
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

procedure StartDecision(var d: Decision; q: Request; retry_slot: RetryIndex);
begin
  undefine d;
  d.valid := true;
  d.request := q;
  d.retry_slot := retry_slot;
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
  if !Trackers[t].active then
    return false;
  endif;
  if Trackers[t].lock = L_REGION then
    return Trackers[t].region = RegionOf(b);
  endif;
  return Trackers[t].block = b;
end;

function ActiveTrackers(): 0..NumTrackers;
var n: 0..NumTrackers;
begin
  n := 0;
  for t: Tracker do
    if Trackers[t].active then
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
    if i < Retry.count then
      if Retry.entries[i].wait = W_READY then
        return i;
      endif;
    endif;
  end;
  return RetryDepth;
end;

function Idle(): boolean;
begin
  return ActiveTrackers() = 0 & !P2.valid & !P3.valid & !P4.valid & !D5.valid &
         Retry.count = 0 & WriteBuffer.count = 0 &
         forall w: Way do !History[w].valid endforall;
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
  q.block := b;
  return q;
end;

-- Requests a core can send, judged on the atomic directory when it is issued.
-- A Put comes from a recorded holder and a Get from a core that holds nothing.
-- A GetM from a sharer writes its entry exactly as a GetM from another core.
function Legal(q: Request): boolean;
var hit_way: WayOpt; holds: boolean;
begin
  hit_way := TrackWay(Reference, q.block);
  holds := IsSharer(Reference, hit_way, q.core) | IsOwner(Reference, hit_way, q.core);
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
  if Retry.count > 0 then
    if Retry.entries[0].wait = W_FREE then
      return false;
    endif;
  endif;
  if RetryDepth - Retry.count < InFlight() + 1 then
    return false;
  endif;
  if WriteSlots - WriteBuffer.count < InFlight() + 1 then
    return false;
  endif;
  return BurstOpen();
end;

-- Reference checks at S4

-- A lock that an atomic directory would see for this request
function RefLocked(q: Request): boolean;
begin
  if exists t: Tracker do LockHits(t, q.block) endexists then
    return true;
  endif;
  if D5.valid & !D5.park then
    if D5.request_lock & D5.request.block = q.block then
      return true;
    endif;
    if D5.evict then
      if D5.evict_lock = L_BLOCK then
        return D5.evict_block = q.block;
      else
        return D5.evict_region = RegionOf(q.block);
      endif;
    endif;
  endif;
  return false;
end;

-- An older request for the same block still undecided
function RefOlderWaiting(q: Request; retry_slot: RetryIndex): boolean;
var limit: RetryIndex;
begin
  if retry_slot = RetryDepth then
    limit := Retry.count;
    if D5.valid & D5.park & D5.retry_slot = RetryDepth & D5.request.block = q.block then
      return true;
    endif;
  else
    limit := retry_slot;
  endif;
  for i: 0..RetryDepth-1 do
    if i < limit & i < Retry.count then
      if Retry.entries[i].request.block = q.block then
        return true;
      endif;
    endif;
  end;
  return false;
end;

function RefWayLocked(w: Way): boolean;
begin
  if exists t: Tracker do Trackers[t].active & Trackers[t].way = w endexists then
    return true;
  endif;
  return D5.valid & !D5.park & D5.request_way = w;
end;

-- Mark a younger lookup as a conflict
procedure Mark(var l: Lookup; kind: WaitKind; t: Tracker);
begin
  if l.valid & !l.conflict then
    l.conflict := true;
    l.wait := kind;
    undefine l.tracker;
    if kind = W_TRACKER then
      l.tracker := t;
    endif;
  endif;
end;

procedure MarkOn(var l: Lookup; t: Tracker);
begin
  Mark(l, W_TRACKER, t);
end;

procedure MarkFor(var l: Lookup; kind: WaitKind);
begin
  if l.valid & !l.conflict then
    l.conflict := true;
    l.wait := kind;
    undefine l.tracker;
  endif;
end;

procedure MarkLike(var l: Lookup; kind: WaitKind; var tracker: Tracker);
begin
  if l.valid & !l.conflict then
    l.conflict := true;
    l.wait := kind;
    undefine l.tracker;
    if kind = W_TRACKER then
      l.tracker := tracker;
    endif;
  endif;
end;

-- Apply the locks and park of the decision in S5 to a younger lookup
procedure Broadcast(var l: Lookup; var t: Tracker; var evict_tracker: Tracker);
begin
  if !l.valid | !D5.valid then
    return;
  endif;
  if D5.park then
    if RegionOf(l.request.block) = RegionOf(D5.request.block) then
      MarkLike(l, D5.wait, D5.tracker);
    endif;
    return;
  endif;
  if D5.request_lock then
    if l.request.block = D5.request.block then
      MarkOn(l, t);
    endif;
    if D5.request_way != NumWays then
      l.locked[D5.request_way] := true;
    endif;
  endif;
  if D5.evict then
    if (D5.evict_lock = L_BLOCK & l.request.block = D5.evict_block) |
       (D5.evict_lock = L_REGION & RegionOf(l.request.block) = D5.evict_region) then
      MarkOn(l, evict_tracker);
    endif;
  endif;
end;

-- Follow the retry entries down when an older one is freed
procedure ShiftSlot(var l: Lookup; freed: RetryIndex);
begin
  if l.valid & l.retry_slot != RetryDepth & l.retry_slot > freed then
    l.retry_slot := l.retry_slot - 1;
  endif;
end;

-- Retry queue updates

procedure RetryFree(i: RetryIndex);
begin
  for j: 0..RetryDepth-2 do
    if j >= i & j + 1 < Retry.count then
      Retry.entries[j] := Retry.entries[j + 1];
    endif;
  end;
  Retry.count := Retry.count - 1;
  undefine Retry.entries[Retry.count];
end;

procedure RetryPark(var d: Decision);
var i: RetryIndex;
begin
  if d.retry_slot = RetryDepth then
    assert Retry.count < RetryDepth "retry queue overflow";
    i := Retry.count;
    Retry.entries[i].request := d.request;
    Retry.count := Retry.count + 1;
  else
    i := d.retry_slot;
  endif;
  Retry.entries[i].wait := d.wait;
  undefine Retry.entries[i].tracker;
  if d.wait = W_TRACKER then
    if Trackers[d.tracker].active then
      Retry.entries[i].tracker := d.tracker;
    else
      Retry.entries[i].wait := W_READY;
    endif;
  elsif d.wait = W_SET | d.wait = W_FREE then
    if ActiveTrackers() = 0 then
      Retry.entries[i].wait := W_READY;
    endif;
  endif;
end;

-- Search at S2 for locks, locked ways and older retry entries as they stand,
-- adding to what the broadcast of this cycle marked
procedure Search(var l: Lookup);
var limit: RetryIndex;
begin
  for w: Way do
    if exists t: Tracker do Trackers[t].active & Trackers[t].way = w endexists then
      l.locked[w] := true;
    endif;
  end;
  for t: Tracker do
    if LockHits(t, l.request.block) then
      MarkOn(l, t);
    endif;
  end;
  if l.retry_slot = RetryDepth then
    limit := Retry.count;
  else
    limit := l.retry_slot;
  endif;
  for i: 0..RetryDepth-1 do
    if i < limit & i < Retry.count then
      if RegionOf(Retry.entries[i].request.block) = RegionOf(l.request.block) then
        if Retry.entries[i].wait = W_TRACKER then
          MarkOn(l, Retry.entries[i].tracker);
        elsif Retry.entries[i].wait = W_ISSUED then
          MarkFor(l, W_READY);
        else
          MarkFor(l, Retry.entries[i].wait);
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
  array_read: boolean;
  t: Tracker;
  evict_tracker: Tracker;
  found: boolean;
  r: WriteRecord;
  merged: boolean;
  retry_slot: RetryIndex;
  v: Way;
  marked: boolean;
begin
  v := choice;
  EmptyDecision(next);
  EmptyLookup(issued);

  -- S5 trackers for the decision, taken from the pool as it stands
  undefine t;
  undefine evict_tracker;
  if D5.valid & !D5.park then
    found := false;
    if D5.request_lock then
      for x: Tracker do
        if !found & !Trackers[x].active then
          t := x;
          found := true;
        endif;
      end;
      assert found "tracker pool overdrawn";
    endif;
    if D5.evict then
      found := false;
      for x: Tracker do
        if !found & !Trackers[x].active & (!D5.request_lock | x != t) then
          evict_tracker := x;
          found := true;
        endif;
      end;
      assert found "tracker pool overdrawn by an eviction";
    endif;
  endif;

  -- S5 lock broadcast to S2, S3 and S4
  marked := (P2.valid & P2.conflict) | (P3.valid & P3.conflict) | (P4.valid & P4.conflict);
  Broadcast(P2, t, evict_tracker);
  Broadcast(P3, t, evict_tracker);
  Broadcast(P4, t, evict_tracker);

  cover "lock broadcast marks a younger lookup"
    !marked & ((P2.valid & P2.conflict) | (P3.valid & P3.conflict) | (P4.valid & P4.conflict));
  cover "allocation broadcast locks the way of a younger lookup"
    D5.valid & !D5.park & D5.request_way != NumWays & (P2.valid | P3.valid | P4.valid);

  -- S4 bypass of the decisions in S5 and just out of S5
  if P4.valid then
    for w: Way do
      if D5.valid & !D5.park & D5.writes[w] then
        cover "S4 takes a changed entry from the decision in S5"
          !SameEntry(P4.view[w], D5.value[w]);
        cover "S4 takes the younger of two decisions for one way"
          Last.valid & !Last.park & Last.writes[w];
        P4.view[w] := D5.value[w];
      elsif Last.valid & !Last.park & Last.writes[w] then
        cover "S4 takes a changed entry from the decision out of S5"
          !SameEntry(P4.view[w], Last.value[w]);
        P4.view[w] := Last.value[w];
      endif;
    end;

    -- Victim collision with the decision in S5
    marked := P4.conflict;
    if D5.valid & !D5.park then
      if D5.evict then
        if (D5.evict_lock = L_BLOCK & D5.evict_block = P4.request.block) |
           (D5.evict_lock = L_REGION & D5.evict_region = RegionOf(P4.request.block)) then
          MarkOn(P4, evict_tracker);
        endif;
      endif;
      if D5.fold & D5.fold_block = P4.request.block then
        MarkFor(P4, W_READY);
      endif;
      if D5.demote & D5.request.block = P4.request.block then
        MarkOn(P4, t);
      endif;
    endif;
    cover "victim collision parks a lookup" !marked & P4.conflict;

    -- Compare with the atomic directory. A lookup that parks on a lock uses no
    -- entry, so only the others must see the set as it is.
    if !P4.conflict then
      for w: Way do
        assert SameEntry(P4.view[w], Reference[w])
          "decision sees a set that differs from the atomic directory";
      end;
    endif;
    if RefLocked(P4.request) then
      assert P4.conflict "lock missed";
    endif;
    if RefOlderWaiting(P4.request, P4.retry_slot) then
      assert P4.conflict "request passed an older request for its block";
    endif;

    -- S4 decision
    StartDecision(next, P4.request, P4.retry_slot);
    if P4.conflict then
      next.park := true;
      next.wait := P4.wait;
      if P4.wait = W_TRACKER then
        next.tracker := P4.tracker;
      endif;
      cover "lookup parked on a lock" true;
    elsif NeedsVictim(P4.view, P4.request) & !AnyVictim(P4.view, P4.locked, P4.request) then
      next.park := true;
      next.wait := W_SET;
      cover "every way locked" true;
    elsif TrackersNeeded(P4.view, P4.locked, P4.request,
                         PickVictim(P4.view, P4.locked, P4.request, v)) > FreeAtS4() then
      next.park := true;
      next.wait := W_FREE;
      cover "too few trackers" true;
    else
      v := PickVictim(P4.view, P4.locked, P4.request, v);
      if NeedsVictim(P4.view, P4.request) then
        assert !RefWayLocked(v) "way of an older decision chosen as a victim";
      endif;
      Decide(P4.view, P4.locked, P4.request, v, next);
      for w: Way do
        if next.writes[w] then
          Reference[w] := next.value[w];
        endif;
      end;
      cover "decision of a retried request" next.retry_slot != RetryDepth;
      cover "decision with an eviction" next.evict;
      cover "decision with a fold" next.fold;
      cover "decision with a demotion" next.demote;
    endif;
  endif;

  -- S3 patch from the write buffer and its history
  if P3.valid then
    for w: Way do
      if History[w].valid then
        cover "S3 takes a changed entry from the history" !SameEntry(P3.view[w], History[w].value);
        P3.view[w] := History[w].value;
      endif;
    end;
    for i: 0..NumWays-1 do
      if i < WriteBuffer.count then
        cover "S3 takes a changed entry from the write buffer"
          !SameEntry(P3.view[WriteBuffer.entries[i].way], WriteBuffer.entries[i].value);
        P3.view[WriteBuffer.entries[i].way] := WriteBuffer.entries[i].value;
      endif;
    end;
  endif;

  -- S2 tracker and retry-queue search
  if P2.valid then
    Search(P2);
  endif;

  -- S1 issue, oldest ready retry first
  array_read := false;
  retry_slot := OldestReady();
  if retry_slot != RetryDepth then
    issued.valid := true;
    issued.request := Retry.entries[retry_slot].request;
    issued.retry_slot := retry_slot;
    Retry.entries[retry_slot].wait := W_ISSUED;
    array_read := true;
  elsif inject & MayIssueNew() then
    issued.valid := true;
    issued.request := q;
    issued.retry_slot := RetryDepth;
    array_read := true;
  endif;
  if array_read then
    issued.view := Macro;
    issued.conflict := false;
    for w: Way do
      issued.locked[w] := false;
    end;
  endif;

  -- Burst pacing
  BurstTick(issued.valid & issued.retry_slot = RetryDepth);

  -- Age the history, then drain one buffered write when the bank is not read
  for w: Way do
    if History[w].valid then
      if History[w].age + 1 = HistoryCycles then
        undefine History[w];
        History[w].valid := false;
      else
        History[w].age := History[w].age + 1;
      endif;
    endif;
  end;
  if !array_read & WriteBuffer.count > 0 then
    r := WriteBuffer.entries[0];
    Macro[r.way] := r.value;
    undefine History[r.way];
    History[r.way].valid := true;
    History[r.way].age := 0;
    History[r.way].value := r.value;
    for i: 0..NumWays-2 do
      if i + 1 < WriteBuffer.count then
        WriteBuffer.entries[i] := WriteBuffer.entries[i + 1];
      endif;
    end;
    WriteBuffer.count := WriteBuffer.count - 1;
    undefine WriteBuffer.entries[WriteBuffer.count];
  endif;

  -- Capture the record, trackers and retry-queue changes of S5
  for tr: Tracker do
    Trackers[tr].fresh := false;
  end;
  if D5.valid then
    if D5.park then
      RetryPark(D5);
    else
      for w: Way do
        if D5.writes[w] then
          merged := false;
          for i: 0..NumWays-1 do
            if i < WriteBuffer.count then
              if WriteBuffer.entries[i].way = w then
                WriteBuffer.entries[i].value := D5.value[w];
                merged := true;
              endif;
            endif;
          end;
          if !merged then
            assert WriteBuffer.count < NumWays "write buffer overflow";
            WriteBuffer.entries[WriteBuffer.count].way := w;
            WriteBuffer.entries[WriteBuffer.count].value := D5.value[w];
            WriteBuffer.count := WriteBuffer.count + 1;
          endif;
        endif;
      end;
      if D5.request_lock then
        undefine Trackers[t];
        Trackers[t].active := true;
        Trackers[t].fresh := true;
        Trackers[t].lock := L_BLOCK;
        Trackers[t].block := D5.request.block;
        Trackers[t].way := D5.request_way;
      endif;
      if D5.evict then
        undefine Trackers[evict_tracker];
        Trackers[evict_tracker].active := true;
        Trackers[evict_tracker].fresh := true;
        Trackers[evict_tracker].lock := D5.evict_lock;
        Trackers[evict_tracker].way := NumWays;
        if D5.evict_lock = L_BLOCK then
          Trackers[evict_tracker].block := D5.evict_block;
        else
          Trackers[evict_tracker].region := D5.evict_region;
        endif;
      endif;
      if D5.retry_slot != RetryDepth then
        RetryFree(D5.retry_slot);
        ShiftSlot(P2, D5.retry_slot);
        ShiftSlot(P3, D5.retry_slot);
        ShiftSlot(P4, D5.retry_slot);
        ShiftSlot(issued, D5.retry_slot);
        if next.valid & next.retry_slot != RetryDepth & next.retry_slot > D5.retry_slot then
          next.retry_slot := next.retry_slot - 1;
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
  undefine Trackers[t];
  Trackers[t].active := false;
  Trackers[t].fresh := false;
  for i: 0..RetryDepth-1 do
    if i < Retry.count then
      if Retry.entries[i].wait = W_SET | Retry.entries[i].wait = W_FREE then
        Retry.entries[i].wait := W_READY;
      elsif Retry.entries[i].wait = W_TRACKER then
        if Retry.entries[i].tracker = t then
          Retry.entries[i].wait := W_READY;
          undefine Retry.entries[i].tracker;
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
    Invalid(Reference[w]);
    undefine History[w];
    History[w].valid := false;
  end;
  undefine WriteBuffer;
  WriteBuffer.count := 0;
  for t: Tracker do
    undefine Trackers[t];
    Trackers[t].active := false;
    Trackers[t].fresh := false;
  end;
  undefine Retry;
  Retry.count := 0;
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
    q.block := b;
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
    Trackers[t].active & !Trackers[t].fresh & !P2.valid & !P3.valid & !P4.valid & !D5.valid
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
    m[w] := exists t: Tracker do Trackers[t].active & Trackers[t].way = w endexists;
  end;
  return m;
end;

function WarmOk(q: Request; v: Way): boolean;
var locked: WayMask;
begin
  locked := LockedWays();
  if exists t: Tracker do LockHits(t, q.block) endexists then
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
    Reference := Macro;
  end;
end;

-- Invariants

invariant "set and write buffer agree with the atomic directory when idle"
  Idle() -> forall w: Way do SameEntry(Macro[w], Reference[w]) endforall;

invariant "no two trackers lock one block"
  forall t: Tracker do
    forall u: Tracker do
      t != u & Trackers[t].active & Trackers[u].active &
      Trackers[t].lock = L_BLOCK & Trackers[u].lock = L_BLOCK ->
        Trackers[t].block != Trackers[u].block
    endforall
  endforall;
