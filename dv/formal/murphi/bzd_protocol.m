-- Brazos-DIR message model

const
  NumCores: 3;
  RegionSize: 2;
  NumBlocks: 3;
  NumRegions: 2;
  NumWays: 2;
  NumTrackers: 3;
  LazyMerge: true;
  MaxOutstanding: 2;
  CacheLines: 2;
  WriteOnlyBlock: 2;

  SnoopDepth: NumBlocks;
  ResponseDepth: 2 * NumBlocks;
  RetryDepth: NumCores;

type
  Core: scalarset(NumCores);
  Tracker: scalarset(NumTrackers);
  Block: 0..NumBlocks-1;
  Region: 0..NumRegions-1;
  Slot: 0..RegionSize-1;
  Way: 0..NumWays-1;
  WayOpt: 0..NumWays;
  RetryIndex: 0..RetryDepth;

  -- Cache line states. C_PN, C_PC and C_PD wait for PutAck with nothing, a clean
  -- copy or a dirty copy in the writeback buffer.
  CacheState: enum { C_I, C_S, C_E, C_M, C_IS, C_IM, C_SM, C_PN, C_PC, C_PD };

  RequestOp: enum { GETS, GETM, UPGRADE, PUTS, PUTE, PUTM };
  SnoopOp: enum { INV, FWDGETS, FWDGETM, BACKINV };
  ResponseOp: enum { INVACK, FWDACK, FWDDATA, WBDATA };
  Grant: enum { G_S, G_E, G_M };

  Format: enum { F_BLOCK, F_REGION };
  BlockState: enum { B_S, B_EM };
  TrackerKind: enum { K_REQUEST, K_EVICT_BLOCK, K_EVICT_REGION };
  Follow: enum { FOLLOW_NONE, FOLLOW_READSEND, FOLLOW_GRANTM, FOLLOW_FORWARD };
  WaitKind: enum { W_TRACKER, W_SET, W_FREE, W_READY };

  -- Data is tracked as whether a copy equals the last store
  Line: record
    state: CacheState;
    current: boolean;
  end;

  RequestMsg: record
    op: RequestOp;
    block: Block;
    current: boolean;
  end;

  SnoopMsg: record
    op: SnoopOp;
    block: Block;
    tracker: Tracker;
    requester: Core;
  end;

  ResponseMsg: record
    op: ResponseOp;
    block: Block;
    tracker: Tracker;
    data_sent: boolean;
    current: boolean;
  end;

  DataMsg: record
    valid: boolean;
    grant: Grant;
    current: boolean;
    tracker: Tracker;
  end;

  SnoopQueue: record
    count: 0..SnoopDepth;
    entries: array [0..SnoopDepth-1] of SnoopMsg;
  end;

  ResponseQueue: record
    count: 0..ResponseDepth;
    entries: array [0..ResponseDepth-1] of ResponseMsg;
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

  TrackerEntry: record
    active: boolean;
    kind: TrackerKind;
    block: Block;
    region: Region;
    requester: Core;
    grant: Grant;
    follow: Follow;
    compack: boolean;
    pending: array [Core] of boolean;
    owner: Core;
    unsent: array [Slot] of boolean;
    pending_blocks: array [Slot] of boolean;
    way: WayOpt;
  end;

  Parked: record
    core: Core;
    request: RequestMsg;
    wait: WaitKind;
    tracker: Tracker;
  end;

  RetryQueue: record
    count: RetryIndex;
    entries: array [0..RetryDepth-1] of Parked;
  end;

var
  Cache: array [Core] of array [Block] of Line;
  SnoopOut: array [Core] of SnoopQueue;
  ResponseIn: array [Core] of ResponseQueue;
  DataIn: array [Core] of array [Block] of DataMsg;
  LlcData: array [Block] of boolean;
  Directory: array [Way] of Entry;
  Trackers: array [Tracker] of TrackerEntry;
  Retry: RetryQueue;
  Draining: boolean;

-- Address helpers

function RegionOf(b: Block): Region;
begin
  return b / RegionSize;
end;

function SlotOf(b: Block): Slot;
begin
  return b % RegionSize;
end;

function BlockExists(r: Region; s: Slot): boolean;
begin
  return r * RegionSize + s < NumBlocks;
end;

function BlockAt(r: Region; s: Slot): Block;
begin
  return r * RegionSize + s;
end;

function Holds(state: CacheState): boolean;
begin
  return state = C_S | state = C_E | state = C_M | state = C_SM;
end;

function Transient(state: CacheState): boolean;
begin
  return state = C_IS | state = C_IM | state = C_SM | state = C_PN | state = C_PC | state = C_PD;
end;

function HasData(state: CacheState): boolean;
begin
  return Holds(state) | state = C_PC | state = C_PD;
end;

-- Queue operations

procedure SendSnoop(c: Core; op: SnoopOp; b: Block; t: Tracker; r: Core);
var m: SnoopMsg;
begin
  undefine m;
  m.op := op;
  m.block := b;
  m.tracker := t;
  if op = FWDGETS | op = FWDGETM then
    m.requester := r;
  endif;
  assert SnoopOut[c].count < SnoopDepth "snoop channel overflow";
  SnoopOut[c].entries[SnoopOut[c].count] := m;
  SnoopOut[c].count := SnoopOut[c].count + 1;
end;

procedure PopSnoop(c: Core);
begin
  for i: 0..SnoopDepth-2 do
    if i + 1 < SnoopOut[c].count then
      SnoopOut[c].entries[i] := SnoopOut[c].entries[i + 1];
    endif;
  end;
  SnoopOut[c].count := SnoopOut[c].count - 1;
  undefine SnoopOut[c].entries[SnoopOut[c].count];
end;

procedure SendResponse(c: Core; op: ResponseOp; b: Block; t: Tracker; data_sent: boolean;
                       current: boolean);
var m: ResponseMsg;
begin
  undefine m;
  m.op := op;
  m.block := b;
  m.tracker := t;
  if op = FWDACK then
    m.data_sent := data_sent;
  endif;
  if op = FWDDATA | op = WBDATA then
    m.current := current;
  endif;
  assert ResponseIn[c].count < ResponseDepth "response-in channel overflow";
  ResponseIn[c].entries[ResponseIn[c].count] := m;
  ResponseIn[c].count := ResponseIn[c].count + 1;
end;

procedure PopResponse(c: Core);
begin
  for i: 0..ResponseDepth-2 do
    if i + 1 < ResponseIn[c].count then
      ResponseIn[c].entries[i] := ResponseIn[c].entries[i + 1];
    endif;
  end;
  ResponseIn[c].count := ResponseIn[c].count - 1;
  undefine ResponseIn[c].entries[ResponseIn[c].count];
end;

procedure SendData(c: Core; b: Block; g: Grant; current: boolean; t: Tracker);
begin
  assert !DataIn[c][b].valid "second Data in flight to one core for one block";
  DataIn[c][b].valid := true;
  DataIn[c][b].grant := g;
  DataIn[c][b].current := current;
  DataIn[c][b].tracker := t;
end;

-- The LLC bank executes commands for a block in order, so a command takes
-- effect when it is sent. Data sampled early is made stale by later stores.
procedure LlcWrite(b: Block; current: boolean);
begin
  LlcData[b] := current;
end;

procedure LlcReadSend(b: Block; c: Core; g: Grant; t: Tracker);
begin
  SendData(c, b, g, LlcData[b], t);
end;

-- Directory lookups

function Tracks(w: Way; b: Block): boolean;
begin
  if !Directory[w].valid then
    return false;
  endif;
  if Directory[w].format = F_BLOCK then
    return Directory[w].block = b;
  endif;
  return Directory[w].region = RegionOf(b) & Directory[w].presence[SlotOf(b)];
end;

function TrackWay(b: Block): WayOpt;
begin
  for w: Way do
    if Tracks(w, b) then
      return w;
    endif;
  end;
  return NumWays;
end;

function OwnWay(c: Core; r: Region): WayOpt;
begin
  for w: Way do
    if Directory[w].valid then
      if Directory[w].format = F_REGION then
        if Directory[w].region = r & Directory[w].owner = c then
          return w;
        endif;
      endif;
    endif;
  end;
  return NumWays;
end;

function FirstInvalid(): WayOpt;
begin
  for w: Way do
    if !Directory[w].valid then
      return w;
    endif;
  end;
  return NumWays;
end;

function PresentCount(w: Way): 0..RegionSize;
var n: 0..RegionSize;
begin
  n := 0;
  for s: Slot do
    if Directory[w].presence[s] then
      n := n + 1;
    endif;
  end;
  return n;
end;

function IsOwnerRecord(w: WayOpt; c: Core): boolean;
begin
  if w = NumWays then
    return false;
  endif;
  if Directory[w].format = F_REGION then
    return Directory[w].owner = c;
  endif;
  if Directory[w].state = B_EM then
    return Directory[w].owner = c;
  endif;
  return false;
end;

function IsSharerRecord(w: WayOpt; c: Core): boolean;
begin
  if w = NumWays then
    return false;
  endif;
  if Directory[w].format = F_BLOCK then
    if Directory[w].state = B_S then
      return Directory[w].sharers[c];
    endif;
  endif;
  return false;
end;

-- Locks

function LocksBlock(t: Tracker; b: Block): boolean;
begin
  if !Trackers[t].active then
    return false;
  endif;
  if Trackers[t].kind = K_EVICT_REGION then
    return Trackers[t].region = RegionOf(b);
  endif;
  return Trackers[t].block = b;
end;

function BlockLocked(b: Block): boolean;
begin
  return exists t: Tracker do LocksBlock(t, b) endexists;
end;

function WayLocked(w: Way): boolean;
begin
  return exists t: Tracker do Trackers[t].active & Trackers[t].way = w endexists;
end;

function FreeTrackers(): 0..NumTrackers;
var n: 0..NumTrackers;
begin
  n := 0;
  for t: Tracker do
    if !Trackers[t].active then
      n := n + 1;
    endif;
  end;
  return n;
end;

-- Snoop target still owes an acknowledgement
function SnoopPending(c: Core; b: Block): boolean;
begin
  return exists t: Tracker do
    Trackers[t].active &
    ((Trackers[t].kind != K_EVICT_REGION & Trackers[t].block = b & Trackers[t].pending[c]) |
     (Trackers[t].kind = K_EVICT_REGION & Trackers[t].region = RegionOf(b) & Trackers[t].owner = c &
      Trackers[t].pending_blocks[SlotOf(b)]))
  endexists;
end;

-- Decision planning

function EffectiveOp(c: Core; m: RequestMsg): RequestOp;
begin
  if m.op = UPGRADE & !IsSharerRecord(TrackWay(m.block), c) then
    return GETM;
  endif;
  return m.op;
end;

-- An older waiting request for the same region
function OlderWaiting(m: RequestMsg; limit: RetryIndex): boolean;
begin
  for i: 0..RetryDepth-1 do
    if i < limit & i < Retry.count then
      if RegionOf(Retry.entries[i].request.block) = RegionOf(m.block) then
        return true;
      endif;
    endif;
  end;
  return false;
end;

function Blocked(m: RequestMsg; limit: RetryIndex): boolean;
begin
  return BlockLocked(m.block) | OlderWaiting(m, limit);
end;

-- The decision places a new entry and has no way of its own to reuse
function NeedsNewWay(c: Core; m: RequestMsg): boolean;
var op: RequestOp; hit_way: WayOpt; own_way: WayOpt;
begin
  op := EffectiveOp(c, m);
  hit_way := TrackWay(m.block);
  own_way := OwnWay(c, RegionOf(m.block));
  if op != GETS & op != GETM then
    return false;
  endif;
  if hit_way = NumWays then
    return own_way = NumWays;
  endif;
  if Directory[hit_way].format = F_REGION & Directory[hit_way].owner != c &
     PresentCount(hit_way) > 1 then
    return op = GETS | own_way = NumWays;
  endif;
  return false;
end;

function NeedsVictim(c: Core; m: RequestMsg): boolean;
begin
  return NeedsNewWay(c, m) & FirstInvalid() = NumWays;
end;

function VictimEligible(c: Core; m: RequestMsg; v: Way): boolean;
begin
  return Directory[v].valid & !WayLocked(v) & v != TrackWay(m.block) &
         v != OwnWay(c, RegionOf(m.block));
end;

function AnyVictim(c: Core; m: RequestMsg): boolean;
begin
  return exists v: Way do VictimEligible(c, m, v) endexists;
end;

-- Region entry that a block victim in EM folds into
function FoldWay(c: Core; m: RequestMsg; v: Way): WayOpt;
var o: Core; r: Region;
begin
  if !LazyMerge then
    return NumWays;
  endif;
  if Directory[v].format != F_BLOCK then
    return NumWays;
  endif;
  if Directory[v].state != B_EM then
    return NumWays;
  endif;
  o := Directory[v].owner;
  r := RegionOf(Directory[v].block);
  for w: Way do
    if w != v & Directory[w].valid then
      if Directory[w].format = F_REGION then
        if Directory[w].region = r & Directory[w].owner = o then
          if !WayLocked(w) & w != TrackWay(m.block) & w != OwnWay(c, RegionOf(m.block)) then
            return w;
          endif;
        endif;
      endif;
    endif;
  end;
  return NumWays;
end;

function MergeTargetBusy(c: Core; m: RequestMsg; v: Way): boolean;
var o: Core; r: Region;
begin
  if Directory[v].format != F_BLOCK then
    return false;
  endif;
  if Directory[v].state != B_EM then
    return false;
  endif;
  o := Directory[v].owner;
  r := RegionOf(Directory[v].block);
  return exists w: Way do
    w != v & Directory[w].valid & Directory[w].format = F_REGION & Directory[w].region = r &
    Directory[w].owner = o
  endexists & FoldWay(c, m, v) = NumWays;
end;

function TrackersNeeded(c: Core; m: RequestMsg; v: Way): 0..2;
var n: 0..2;
begin
  n := 0;
  if m.op = GETS | m.op = GETM | m.op = UPGRADE then
    n := 1;
  endif;
  if NeedsVictim(c, m) then
    if FoldWay(c, m, v) = NumWays then
      n := n + 1;
    endif;
  endif;
  return n;
end;

-- Only one victim choice fires unless a real choice exists
function ChoiceOk(c: Core; m: RequestMsg; limit: RetryIndex; v: Way): boolean;
begin
  if Blocked(m, limit) then
    return v = 0;
  endif;
  if !NeedsVictim(c, m) then
    return v = 0;
  endif;
  if !AnyVictim(c, m) then
    return v = 0;
  endif;
  return VictimEligible(c, m, v);
end;

-- Directory updates

procedure ClearEntry(w: Way);
begin
  undefine Directory[w];
  Directory[w].valid := false;
end;

procedure SetRegionEntry(w: Way; o: Core; b: Block);
begin
  undefine Directory[w];
  Directory[w].valid := true;
  Directory[w].format := F_REGION;
  Directory[w].owner := o;
  Directory[w].region := RegionOf(b);
  for s: Slot do
    Directory[w].presence[s] := false;
  end;
  Directory[w].presence[SlotOf(b)] := true;
end;

procedure SetOwnedBlock(w: Way; o: Core; b: Block);
begin
  undefine Directory[w];
  Directory[w].valid := true;
  Directory[w].format := F_BLOCK;
  Directory[w].block := b;
  Directory[w].state := B_EM;
  Directory[w].owner := o;
end;

procedure SetSharedPair(w: Way; o: Core; r: Core; b: Block);
begin
  undefine Directory[w];
  Directory[w].valid := true;
  Directory[w].format := F_BLOCK;
  Directory[w].block := b;
  Directory[w].state := B_S;
  for x: Core do
    Directory[w].sharers[x] := (x = o | x = r);
  end;
end;

procedure ClearBit(w: Way; b: Block);
begin
  Directory[w].presence[SlotOf(b)] := false;
  if PresentCount(w) = 0 then
    ClearEntry(w);
  endif;
end;

procedure AllocTracker(var t: Tracker; kind: TrackerKind);
var found: boolean;
begin
  found := false;
  for x: Tracker do
    if !found & !Trackers[x].active then
      t := x;
      found := true;
    endif;
  end;
  assert found "no free tracker";
  undefine Trackers[t];
  Trackers[t].active := true;
  Trackers[t].kind := kind;
  Trackers[t].way := NumWays;
  if kind != K_EVICT_REGION then
    for x: Core do
      Trackers[t].pending[x] := false;
    end;
  endif;
end;

-- Evict or fold the entry in way v
procedure Evict(c: Core; m: RequestMsg; v: Way);
var fold_way: WayOpt; t: Tracker; b: Block;
begin
  fold_way := FoldWay(c, m, v);
  cover "merge target locked, victim evicted" MergeTargetBusy(c, m, v);
  if fold_way != NumWays then
    cover "fold of a block victim" true;
    Directory[fold_way].presence[SlotOf(Directory[v].block)] := true;
    ClearEntry(v);
    return;
  endif;

  -- Block victim
  if Directory[v].format = F_BLOCK then
    b := Directory[v].block;
    AllocTracker(t, K_EVICT_BLOCK);
    Trackers[t].block := b;
    if Directory[v].state = B_S then
      for x: Core do
        if Directory[v].sharers[x] then
          Trackers[t].pending[x] := true;
          SendSnoop(x, INV, b, t, x);
        endif;
      end;
    else
      Trackers[t].pending[Directory[v].owner] := true;
      SendSnoop(Directory[v].owner, BACKINV, b, t, Directory[v].owner);
    endif;
    ClearEntry(v);
    return;
  endif;

  -- Region victim, BackInvs leave paced
  cover "region victim whose region has a block locked by a request"
    exists x: Tracker do
      Trackers[x].active & Trackers[x].kind = K_REQUEST &
      RegionOf(Trackers[x].block) = Directory[v].region
    endexists;
  AllocTracker(t, K_EVICT_REGION);
  Trackers[t].region := Directory[v].region;
  Trackers[t].owner := Directory[v].owner;
  for s: Slot do
    Trackers[t].unsent[s] := Directory[v].presence[s];
    Trackers[t].pending_blocks[s] := Directory[v].presence[s];
  end;
  ClearEntry(v);
end;

-- Way that takes a new entry
procedure PlaceWay(c: Core; m: RequestMsg; v: Way; var w: Way);
var free_way: WayOpt;
begin
  free_way := FirstInvalid();
  if free_way = NumWays then
    Evict(c, m, v);
    w := v;
  else
    w := free_way;
  endif;
end;

procedure RequestTracker(var t: Tracker; c: Core; b: Block);
begin
  AllocTracker(t, K_REQUEST);
  Trackers[t].block := b;
  Trackers[t].requester := c;
  Trackers[t].compack := true;
  Trackers[t].follow := FOLLOW_NONE;
end;

-- Stores

procedure Store(c: Core; b: Block);
begin
  for x: Core do
    if HasData(Cache[x][b].state) then
      Cache[x][b].current := false;
    endif;
    if DataIn[x][b].valid then
      DataIn[x][b].current := false;
    endif;
    for i: 0..ResponseDepth-1 do
      if i < ResponseIn[x].count then
        if (ResponseIn[x].entries[i].op = FWDDATA | ResponseIn[x].entries[i].op = WBDATA) &
           ResponseIn[x].entries[i].block = b then
          ResponseIn[x].entries[i].current := false;
        endif;
      endif;
    end;
  end;
  for i: 0..RetryDepth-1 do
    if i < Retry.count then
      if Retry.entries[i].request.op = PUTM & Retry.entries[i].request.block = b then
        Retry.entries[i].request.current := false;
      endif;
    endif;
  end;
  LlcData[b] := false;
  Cache[c][b].state := C_M;
  Cache[c][b].current := true;
end;

-- Tracker retirement

procedure Wake(t: Tracker);
begin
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

procedure Retire(t: Tracker);
begin
  undefine Trackers[t];
  Trackers[t].active := false;
  Wake(t);
end;

-- Grants that need no data take effect when sent, and their CompAck when the
-- core installs the grant, since the lock holds the block until then

procedure GrantM(t: Tracker);
var c: Core; b: Block;
begin
  c := Trackers[t].requester;
  b := Trackers[t].block;
  if Cache[c][b].state != C_SM then
    error "GrantM not expected in this state";
  endif;
  assert Cache[c][b].current "Upgrade granted over stale data";
  Store(c, b);
  Trackers[t].compack := false;
end;

procedure PutAck(c: Core; b: Block);
begin
  if Cache[c][b].state != C_PN & Cache[c][b].state != C_PC & Cache[c][b].state != C_PD then
    error "PutAck not expected in this state";
  endif;
  Cache[c][b].state := C_I;
  undefine Cache[c][b].current;
end;

-- Decide a request that passed its lock and tracker checks
procedure Apply(c: Core; m: RequestMsg; v: Way);
var
  op: RequestOp;
  b: Block;
  hit_way: WayOpt;
  own_way: WayOpt;
  o: Core;
  t: Tracker;
  w: Way;
  snooped: boolean;
begin
  op := EffectiveOp(c, m);
  b := m.block;
  hit_way := TrackWay(b);
  own_way := OwnWay(c, RegionOf(b));

  if m.op = UPGRADE & op = GETM then
    cover "Upgrade served as GetM" true;
    if hit_way != NumWays then
      cover "Upgrade served as GetM on an owned block"
        Directory[hit_way].format = F_REGION | Directory[hit_way].state = B_EM;
    endif;
  endif;

  switch op

  case GETS, GETM:
    if IsOwnerRecord(hit_way, c) then
      error "Get from the recorded owner";
    endif;
    RequestTracker(t, c, b);

    -- Nothing found, track as private
    if hit_way = NumWays then
      if own_way != NumWays then
        Directory[own_way].presence[SlotOf(b)] := true;
        w := own_way;
      else
        PlaceWay(c, m, v, w);
        SetRegionEntry(w, c, b);
      endif;
      Trackers[t].way := w;
      if op = GETS then
        LlcReadSend(b, c, G_E, t);
      else
        LlcReadSend(b, c, G_M, t);
      endif;

    -- Block entry in S
    elsif Directory[hit_way].format = F_BLOCK & Directory[hit_way].state = B_S then
      Trackers[t].way := hit_way;
      if op = GETS then
        Directory[hit_way].sharers[c] := true;
        LlcReadSend(b, c, G_S, t);
      else
        snooped := false;
        for x: Core do
          if x != c & Directory[hit_way].sharers[x] then
            Trackers[t].pending[x] := true;
            SendSnoop(x, INV, b, t, x);
            snooped := true;
          endif;
        end;
        SetOwnedBlock(hit_way, c, b);
        if snooped then
          Trackers[t].follow := FOLLOW_READSEND;
          Trackers[t].grant := G_M;
        else
          LlcReadSend(b, c, G_M, t);
        endif;
      endif;

    -- Owned block entry or region bit
    else
      o := Directory[hit_way].owner;
      Trackers[t].pending[o] := true;
      Trackers[t].follow := FOLLOW_FORWARD;
      if op = GETS then
        Trackers[t].grant := G_S;
        SendSnoop(o, FWDGETS, b, t, c);
        if Directory[hit_way].format = F_BLOCK then
          SetSharedPair(hit_way, o, c, b);
          w := hit_way;
        else
          cover "demotion" true;
          cover "demotion while the owner's Put is in flight"
            Cache[o][b].state = C_PC | Cache[o][b].state = C_PD | Cache[o][b].state = C_PN;
          ClearBit(hit_way, b);
          if Directory[hit_way].valid then
            PlaceWay(c, m, v, w);
          else
            w := hit_way;
          endif;
          SetSharedPair(w, o, c, b);
        endif;
        Trackers[t].way := w;
      else
        Trackers[t].grant := G_M;
        SendSnoop(o, FWDGETM, b, t, c);
        if Directory[hit_way].format = F_BLOCK then
          if own_way != NumWays then
            ClearEntry(hit_way);
            Directory[own_way].presence[SlotOf(b)] := true;
            w := own_way;
          else
            SetRegionEntry(hit_way, c, b);
            w := hit_way;
          endif;
        else
          ClearBit(hit_way, b);
          if own_way != NumWays then
            Directory[own_way].presence[SlotOf(b)] := true;
            w := own_way;
          elsif Directory[hit_way].valid then
            PlaceWay(c, m, v, w);
            SetRegionEntry(w, c, b);
          else
            w := hit_way;
            SetRegionEntry(w, c, b);
          endif;
        endif;
        Trackers[t].way := w;
      endif;
    endif;

  case UPGRADE:
    RequestTracker(t, c, b);
    Trackers[t].way := hit_way;
    snooped := false;
    for x: Core do
      if x != c & Directory[hit_way].sharers[x] then
        Trackers[t].pending[x] := true;
        SendSnoop(x, INV, b, t, x);
        snooped := true;
      endif;
    end;
    SetOwnedBlock(hit_way, c, b);
    if snooped then
      Trackers[t].follow := FOLLOW_GRANTM;
    else
      GrantM(t);
      Retire(t);
    endif;

  case PUTS:
    if IsSharerRecord(hit_way, c) then
      Directory[hit_way].sharers[c] := false;
      if !(exists x: Core do Directory[hit_way].sharers[x] endexists) then
        ClearEntry(hit_way);
      endif;
    else
      cover "stale PutS" true;
    endif;
    PutAck(c, b);

  case PUTE, PUTM:
    if IsOwnerRecord(hit_way, c) then
      if Directory[hit_way].format = F_BLOCK then
        ClearEntry(hit_way);
      else
        ClearBit(hit_way, b);
      endif;
      if op = PUTM then
        LlcWrite(b, m.current);
      endif;
    else
      cover "stale PutE or PutM" true;
    endif;
    PutAck(c, b);
  endswitch;
end;

-- Retry queue

function ParkSlot(entry: RetryIndex): RetryIndex;
begin
  if entry = RetryDepth then
    return Retry.count;
  endif;
  return entry;
end;

procedure ParkEntry(c: Core; m: RequestMsg; entry: RetryIndex);
begin
  if entry = RetryDepth then
    assert Retry.count < RetryDepth "retry queue overflow";
    Retry.entries[Retry.count].core := c;
    Retry.entries[Retry.count].request := m;
    Retry.count := Retry.count + 1;
  endif;
end;

procedure ParkOn(c: Core; m: RequestMsg; entry: RetryIndex; t: Tracker);
var i: RetryIndex;
begin
  i := ParkSlot(entry);
  ParkEntry(c, m, entry);
  Retry.entries[i].wait := W_TRACKER;
  Retry.entries[i].tracker := t;
end;

procedure ParkFor(c: Core; m: RequestMsg; entry: RetryIndex; kind: WaitKind);
var i: RetryIndex;
begin
  i := ParkSlot(entry);
  ParkEntry(c, m, entry);
  Retry.entries[i].wait := kind;
  undefine Retry.entries[i].tracker;
end;

procedure RemoveRetry(entry: RetryIndex);
begin
  for i: 0..RetryDepth-2 do
    if i >= entry & i + 1 < Retry.count then
      Retry.entries[i] := Retry.entries[i + 1];
    endif;
  end;
  Retry.count := Retry.count - 1;
  undefine Retry.entries[Retry.count];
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

function NewRequestsHeld(): boolean;
begin
  if OldestReady() != RetryDepth then
    return true;
  endif;
  if Retry.count > 0 then
    return Retry.entries[0].wait = W_FREE;
  endif;
  return false;
end;

-- Decide, or park on the lock, the older entry, a way or a tracker
procedure Issue(c: Core; m: RequestMsg; entry: RetryIndex; v: Way);
var limit: RetryIndex; done: boolean;
begin
  if entry = RetryDepth then
    limit := Retry.count;
  else
    limit := entry;
  endif;

  -- Park on a lock
  done := false;
  for x: Tracker do
    if !done & LocksBlock(x, m.block) then
      if Trackers[x].kind = K_EVICT_REGION & (m.op = GETS | m.op = GETM) then
        cover "request meets its region as the chosen victim"
          (exists y: Core do y != c & y = Trackers[x].owner endexists);
      endif;
      ParkOn(c, m, entry, x);
      done := true;
    endif;
  end;
  if done then
    return;
  endif;

  -- Park behind an older request for the region
  for i: 0..RetryDepth-1 do
    if !done & i < limit & i < Retry.count then
      if RegionOf(Retry.entries[i].request.block) = RegionOf(m.block) then
        assert Retry.entries[i].wait != W_READY "younger entry passed a ready one";
        if Retry.entries[i].wait = W_TRACKER then
          ParkOn(c, m, entry, Retry.entries[i].tracker);
        else
          ParkFor(c, m, entry, Retry.entries[i].wait);
        endif;
        done := true;
      endif;
    endif;
  end;
  if done then
    return;
  endif;

  -- Park when no way can be had
  if NeedsVictim(c, m) & !AnyVictim(c, m) then
    cover "every way locked" true;
    ParkFor(c, m, entry, W_SET);
    return;
  endif;

  -- Park when trackers are short
  if TrackersNeeded(c, m, v) > FreeTrackers() then
    ParkFor(c, m, entry, W_FREE);
    return;
  endif;

  if entry != RetryDepth then
    RemoveRetry(entry);
  endif;
  Apply(c, m, v);
end;

-- Tracker completion

procedure Progress(t: Tracker);
begin
  if Trackers[t].kind = K_EVICT_REGION then
    if !(exists s: Slot do Trackers[t].pending_blocks[s] endexists) then
      Retire(t);
    endif;
    return;
  endif;
  if exists x: Core do Trackers[t].pending[x] endexists then
    return;
  endif;
  if Trackers[t].kind = K_EVICT_BLOCK then
    Retire(t);
    return;
  endif;
  if Trackers[t].follow = FOLLOW_READSEND then
    LlcReadSend(Trackers[t].block, Trackers[t].requester, Trackers[t].grant, t);
    Trackers[t].follow := FOLLOW_NONE;
    undefine Trackers[t].grant;
  elsif Trackers[t].follow = FOLLOW_GRANTM then
    GrantM(t);
    Trackers[t].follow := FOLLOW_NONE;
  endif;
  assert Trackers[t].follow = FOLLOW_NONE "forward still open with no acknowledgement due";
  if !Trackers[t].compack then
    Retire(t);
  endif;
end;

-- Initial state

startstate
begin
  for c: Core do
    for b: Block do
      undefine Cache[c][b];
      Cache[c][b].state := C_I;
      undefine DataIn[c][b];
      DataIn[c][b].valid := false;
    end;
    undefine SnoopOut[c];
    SnoopOut[c].count := 0;
    undefine ResponseIn[c];
    ResponseIn[c].count := 0;
  end;
  for b: Block do
    LlcData[b] := true;
  end;
  for w: Way do
    ClearEntry(w);
  end;
  for t: Tracker do
    undefine Trackers[t];
    Trackers[t].active := false;
  end;
  undefine Retry;
  Retry.count := 0;
  Draining := false;
end;

-- Traffic limit of the model. A core sends one request or Put at a time, and
-- only while fewer than MaxOutstanding transactions run, counting evictions.
function MayRequest(c: Core): boolean;
var n: 0..NumCores + NumTrackers;
begin
  n := 0;
  for x: Core do
    if exists y: Block do Transient(Cache[x][y].state) endexists then
      if x = c then
        return false;
      endif;
      n := n + 1;
    endif;
  end;
  for t: Tracker do
    if Trackers[t].active then
      if Trackers[t].kind != K_REQUEST then
        n := n + 1;
      endif;
    endif;
  end;
  return n < MaxOutstanding;
end;

-- The block of the second region is only written, with GetM and PutM
function MayWrite(op: RequestOp; b: Block): boolean;
begin
  return b != WriteOnlyBlock | op = GETM | op = PUTM;
end;

-- Lines in use by a core, held or in transit
function LinesUsed(c: Core): 0..NumBlocks;
var n: 0..NumBlocks;
begin
  n := 0;
  for x: Block do
    if Cache[c][x].state != C_I then
      n := n + 1;
    endif;
  end;
  return n;
end;

procedure TakeAck(c: Core; m: ResponseMsg);
var t: Tracker; b: Block; s: Slot;
begin
  t := m.tracker;
  b := m.block;
  if !Trackers[t].active then
    error "acknowledgement for an idle tracker";
  endif;

  switch m.op

  case FWDACK:
    if Trackers[t].kind != K_REQUEST | Trackers[t].block != b | !Trackers[t].pending[c] |
       Trackers[t].follow != FOLLOW_FORWARD then
      error "FwdAck not expected";
    endif;
    Trackers[t].pending[c] := false;
    Trackers[t].follow := FOLLOW_NONE;
    if !m.data_sent then
      LlcReadSend(b, Trackers[t].requester, Trackers[t].grant, t);
    endif;
    undefine Trackers[t].grant;

  case INVACK:
    if Trackers[t].kind = K_EVICT_REGION then
      s := SlotOf(b);
      if Trackers[t].region != RegionOf(b) | Trackers[t].owner != c |
         !Trackers[t].pending_blocks[s] | Trackers[t].unsent[s] then
        error "InvAck not expected";
      endif;
      Trackers[t].pending_blocks[s] := false;
    else
      if Trackers[t].block != b | !Trackers[t].pending[c] then
        error "InvAck not expected";
      endif;
      if Trackers[t].kind = K_REQUEST then
        if Trackers[t].follow = FOLLOW_FORWARD then
          error "InvAck for a forward";
        endif;
      endif;
      Trackers[t].pending[c] := false;
    endif;

  else
    error "data message without its acknowledgement";
  endswitch;

  Progress(t);
end;

procedure CompAck(c: Core; b: Block; t: Tracker);
begin
  if !Trackers[t].active then
    error "CompAck for an idle tracker";
  endif;
  if Trackers[t].kind != K_REQUEST | Trackers[t].block != b | Trackers[t].requester != c |
     !Trackers[t].compack then
    error "CompAck not expected";
  endif;
  cover "CompAck ahead of the FwdAck" Trackers[t].follow = FOLLOW_FORWARD;
  Trackers[t].compack := false;
  Progress(t);
end;

-- Check a FwdData or WbData and write it to the LLC
procedure TakeData(c: Core; m: ResponseMsg);
var t: Tracker; b: Block;
begin
  t := m.tracker;
  b := m.block;
  if !Trackers[t].active then
    error "data for an idle tracker";
  endif;
  if m.op = FWDDATA then
    if Trackers[t].kind != K_REQUEST | Trackers[t].block != b | !Trackers[t].pending[c] |
       Trackers[t].follow != FOLLOW_FORWARD then
      error "FwdData not expected";
    endif;
    if Trackers[t].grant != G_S then
      error "FwdData for a FwdGetM";
    endif;
  elsif Trackers[t].kind = K_EVICT_BLOCK then
    if Trackers[t].block != b | !Trackers[t].pending[c] then
      error "WbData not expected";
    endif;
  elsif Trackers[t].kind = K_EVICT_REGION then
    if Trackers[t].region != RegionOf(b) | Trackers[t].owner != c |
       !Trackers[t].pending_blocks[SlotOf(b)] |
       Trackers[t].unsent[SlotOf(b)] then
      error "WbData not expected";
    endif;
  else
    error "WbData for a request tracker";
  endif;
  LlcWrite(b, m.current);
end;

-- Requests reach the home when they are sent. A request in the mesh and one
-- parked at the home are decided alike, and a parked one keeps its place.
function MakeRequest(op: RequestOp; b: Block): RequestMsg;
var m: RequestMsg;
begin
  undefine m;
  m.op := op;
  m.block := b;
  return m;
end;

function MaySend(c: Core; op: RequestOp; b: Block): boolean;
begin
  return !Draining & !NewRequestsHeld() & MayRequest(c) & MayWrite(op, b);
end;

-- Core requests and Puts

ruleset c: Core; b: Block; v: Way do

  rule "GetS"
    Cache[c][b].state = C_I & LinesUsed(c) < CacheLines & MaySend(c, GETS, b) &
    ChoiceOk(c, MakeRequest(GETS, b), Retry.count, v)
  ==>
  begin
    Cache[c][b].state := C_IS;
    Issue(c, MakeRequest(GETS, b), RetryDepth, v);
  end;

  rule "GetM"
    Cache[c][b].state = C_I & LinesUsed(c) < CacheLines & MaySend(c, GETM, b) &
    ChoiceOk(c, MakeRequest(GETM, b), Retry.count, v)
  ==>
  begin
    Cache[c][b].state := C_IM;
    Issue(c, MakeRequest(GETM, b), RetryDepth, v);
  end;

  rule "Upgrade"
    Cache[c][b].state = C_S & MaySend(c, UPGRADE, b) &
    ChoiceOk(c, MakeRequest(UPGRADE, b), Retry.count, v)
  ==>
  begin
    Cache[c][b].state := C_SM;
    Issue(c, MakeRequest(UPGRADE, b), RetryDepth, v);
  end;

  rule "PutS"
    Cache[c][b].state = C_S & MaySend(c, PUTS, b) & v = 0
  ==>
  begin
    Cache[c][b].state := C_PN;
    undefine Cache[c][b].current;
    Issue(c, MakeRequest(PUTS, b), RetryDepth, v);
  end;

  rule "PutE"
    Cache[c][b].state = C_E & MaySend(c, PUTE, b) & v = 0
  ==>
  begin
    Cache[c][b].state := C_PC;
    Issue(c, MakeRequest(PUTE, b), RetryDepth, v);
  end;

  rule "PutM"
    Cache[c][b].state = C_M & MaySend(c, PUTM, b) & v = 0
  ==>
  var m: RequestMsg;
  begin
    m := MakeRequest(PUTM, b);
    m.current := Cache[c][b].current;
    Cache[c][b].state := C_PD;
    Issue(c, m, RetryDepth, v);
  end;

end;

-- Data from the LLC bank or a forwarding owner, answered by CompAck

ruleset c: Core; b: Block do
  rule "receive Data"
    DataIn[c][b].valid
  ==>
  var t: Tracker;
  begin
    if Cache[c][b].state = C_IS & DataIn[c][b].grant = G_S then
      Cache[c][b].state := C_S;
    elsif Cache[c][b].state = C_IS & DataIn[c][b].grant = G_E then
      Cache[c][b].state := C_E;
    elsif Cache[c][b].state = C_IM & DataIn[c][b].grant = G_M then
      Cache[c][b].state := C_M;
    else
      error "Data not expected in this state";
    endif;
    Cache[c][b].current := DataIn[c][b].current;
    t := DataIn[c][b].tracker;
    undefine DataIn[c][b];
    DataIn[c][b].valid := false;
    if Cache[c][b].state = C_M then
      assert Cache[c][b].current "GetM returned stale data";
      Store(c, b);
    endif;
    CompAck(c, b, t);
  end;
end;

-- Snoops

ruleset c: Core do
  rule "receive snoop"
    SnoopOut[c].count > 0
  ==>
  var m: SnoopMsg; b: Block; state: CacheState; directory_induced: boolean;
  begin
    m := SnoopOut[c].entries[0];
    b := m.block;
    state := Cache[c][b].state;
    PopSnoop(c);
    directory_induced := Trackers[m.tracker].kind != K_REQUEST;

    switch m.op

    case INV:
      cover "Upgrade crossing an Inv" state = C_SM;
      cover "Inv to a core that no longer holds the block"
        state = C_I | state = C_IS | state = C_IM;
      cover "PutS crossing a directory-induced Inv" state = C_PN & directory_induced;
      switch state
      case C_S:
        Cache[c][b].state := C_I;
        undefine Cache[c][b].current;
      case C_SM:
        Cache[c][b].state := C_IM;
        undefine Cache[c][b].current;
      case C_I, C_IS, C_IM:
      case C_PN, C_PC:
        Cache[c][b].state := C_PN;
        undefine Cache[c][b].current;
      else
        error "Inv to a core that holds the block in E or M";
      endswitch;
      SendResponse(c, INVACK, b, m.tracker, false, false);

    case BACKINV:
      cover "PutM crossing a directory-induced BackInv" state = C_PD;
      cover "PutE crossing a directory-induced BackInv" state = C_PC;
      switch state
      case C_M:
        SendResponse(c, WBDATA, b, m.tracker, false, Cache[c][b].current);
        Cache[c][b].state := C_I;
        undefine Cache[c][b].current;
      case C_PD:
        SendResponse(c, WBDATA, b, m.tracker, false, Cache[c][b].current);
        Cache[c][b].state := C_PN;
        undefine Cache[c][b].current;
      case C_E, C_S:
        Cache[c][b].state := C_I;
        undefine Cache[c][b].current;
      case C_PC:
        Cache[c][b].state := C_PN;
        undefine Cache[c][b].current;
      case C_PN:
      else
        error "BackInv not expected in this state";
      endswitch;
      SendResponse(c, INVACK, b, m.tracker, false, false);

    case FWDGETS:
      cover "PutE crossing FwdGetS" state = C_PC;
      cover "PutM crossing FwdGetS" state = C_PD;
      switch state
      case C_E:
        SendData(m.requester, b, G_S, Cache[c][b].current, m.tracker);
        Cache[c][b].state := C_S;
        SendResponse(c, FWDACK, b, m.tracker, true, false);
      case C_M:
        SendData(m.requester, b, G_S, Cache[c][b].current, m.tracker);
        SendResponse(c, FWDDATA, b, m.tracker, false, Cache[c][b].current);
        Cache[c][b].state := C_S;
        SendResponse(c, FWDACK, b, m.tracker, true, false);
      case C_PD:
        SendData(m.requester, b, G_S, Cache[c][b].current, m.tracker);
        SendResponse(c, FWDDATA, b, m.tracker, false, Cache[c][b].current);
        Cache[c][b].state := C_PC;
        SendResponse(c, FWDACK, b, m.tracker, true, false);
      case C_PC, C_PN:
        SendResponse(c, FWDACK, b, m.tracker, false, false);
      else
        error "FwdGetS not expected in this state";
      endswitch;

    case FWDGETM:
      cover "PutE crossing FwdGetM" state = C_PC;
      cover "PutM crossing FwdGetM" state = C_PD;
      switch state
      case C_E, C_M:
        SendData(m.requester, b, G_M, Cache[c][b].current, m.tracker);
        Cache[c][b].state := C_I;
        undefine Cache[c][b].current;
        SendResponse(c, FWDACK, b, m.tracker, true, false);
      case C_PD:
        SendData(m.requester, b, G_M, Cache[c][b].current, m.tracker);
        Cache[c][b].state := C_PN;
        undefine Cache[c][b].current;
        SendResponse(c, FWDACK, b, m.tracker, true, false);
      case C_PC, C_PN:
        Cache[c][b].state := C_PN;
        undefine Cache[c][b].current;
        SendResponse(c, FWDACK, b, m.tracker, false, false);
      else
        error "FwdGetM not expected in this state";
      endswitch;
    endswitch;
  end;

end;

-- Home retries, acknowledgements and pacing

ruleset v: Way do
  rule "retry oldest ready"
    OldestReady() != RetryDepth &
    ChoiceOk(Retry.entries[OldestReady()].core, Retry.entries[OldestReady()].request,
             OldestReady(), v)
  ==>
  var i: RetryIndex;
  begin
    i := OldestReady();
    Issue(Retry.entries[i].core, Retry.entries[i].request, i, v);
  end;
end;

-- Data is written before the acknowledgement behind it counts. Both leave the
-- core back to back on one channel, so they are taken in one step.
ruleset c: Core do
  rule "receive acknowledgement"
    ResponseIn[c].count > 0
  ==>
  var m: ResponseMsg; a: ResponseMsg;
  begin
    m := ResponseIn[c].entries[0];
    PopResponse(c);
    if m.op = FWDDATA | m.op = WBDATA then
      TakeData(c, m);
      assert ResponseIn[c].count > 0 "data message without its acknowledgement";
      a := ResponseIn[c].entries[0];
      PopResponse(c);
      assert a.tracker = m.tracker & a.block = m.block & (a.op = FWDACK | a.op = INVACK)
        "data message followed by another message";
      TakeAck(c, a);
    else
      TakeAck(c, m);
    endif;
  end;
end;

ruleset t: Tracker do
  rule "send paced BackInv"
    Trackers[t].active & Trackers[t].kind = K_EVICT_REGION &
    exists s: Slot do Trackers[t].unsent[s] endexists
  ==>
  var done: boolean;
  begin
    done := false;
    for s: Slot do
      if !done & Trackers[t].unsent[s] then
        Trackers[t].unsent[s] := false;
        SendSnoop(Trackers[t].owner, BACKINV, BlockAt(Trackers[t].region, s), t, Trackers[t].owner);
        done := true;
      endif;
    end;
  end;
end;

-- Progress. New requests stop at any moment, and every transaction must then
-- finish. A state with nothing left to fire short of quiescence is a deadlock.

function Quiescent(): boolean;
begin
  return Retry.count = 0 &
    (forall t: Tracker do !Trackers[t].active endforall) &
    (forall x: Core do
       SnoopOut[x].count = 0 & ResponseIn[x].count = 0 &
       forall b: Block do
         !DataIn[x][b].valid & !Transient(Cache[x][b].state)
       endforall
     endforall);
end;

rule "stop new requests"
  !Draining
==>
begin
  Draining := true;
end;

rule "resume after quiescence"
  Draining & Quiescent()
==>
begin
  Draining := false;
end;

-- Invariants

invariant "single writer or many readers"
  forall b: Block do
    forall x: Core do
      forall y: Core do
        x != y & (Cache[x][b].state = C_E | Cache[x][b].state = C_M) -> !Holds(Cache[y][b].state)
      endforall
    endforall
  endforall;

invariant "every load returns the last store"
  forall b: Block do
    forall x: Core do
      Holds(Cache[x][b].state) -> Cache[x][b].current
    endforall
  endforall;

invariant "tracking is a superset of cache contents"
  forall b: Block do
    forall x: Core do
      Holds(Cache[x][b].state) ->
        (IsSharerRecord(TrackWay(b), x) | IsOwnerRecord(TrackWay(b), x) | SnoopPending(x, b)) &
        ((Cache[x][b].state = C_E | Cache[x][b].state = C_M) ->
          (IsOwnerRecord(TrackWay(b), x) | SnoopPending(x, b)))
    endforall
  endforall;

invariant "a region bit is set only for a block its owner holds alone"
  forall w: Way do
    Directory[w].valid & Directory[w].format = F_REGION ->
      forall s: Slot do
        Directory[w].presence[s] ->
          BlockExists(Directory[w].region, s) &
          forall x: Core do
            x != Directory[w].owner & Holds(Cache[x][BlockAt(Directory[w].region, s)].state) ->
              SnoopPending(x, BlockAt(Directory[w].region, s))
          endforall
      endforall
  endforall;

invariant "a block is tracked by at most one entry"
  forall b: Block do
    forall w: Way do
      forall u: Way do
        w != u & Tracks(w, b) -> !Tracks(u, b)
      endforall
    endforall
  endforall;

invariant "one region entry per region and owner"
  forall w: Way do
    forall u: Way do
      w != u & Directory[w].valid & Directory[u].valid &
      Directory[w].format = F_REGION & Directory[u].format = F_REGION ->
        Directory[w].region != Directory[u].region | Directory[w].owner != Directory[u].owner
    endforall
  endforall;

invariant "no two trackers hold one block"
  forall t: Tracker do
    forall u: Tracker do
      t != u & Trackers[t].active & Trackers[u].active & Trackers[t].kind != K_EVICT_REGION &
      Trackers[u].kind != K_EVICT_REGION -> Trackers[t].block != Trackers[u].block
    endforall
  endforall;

invariant "a request tracker locks the way that tracks its block"
  forall t: Tracker do
    Trackers[t].active & Trackers[t].kind = K_REQUEST ->
      Trackers[t].way = TrackWay(Trackers[t].block)
  endforall;

cover "a holder that the record no longer shows, its snoop pending"
  exists b: Block do
    exists x: Core do
      Holds(Cache[x][b].state) & !IsSharerRecord(TrackWay(b), x) & !IsOwnerRecord(TrackWay(b), x)
    endexists
  endexists;

cover "a region bit for a block another core still holds, its snoop pending"
  exists w: Way do
    Directory[w].valid & Directory[w].format = F_REGION &
    exists s: Slot do
      Directory[w].presence[s] &
      exists x: Core do
        x != Directory[w].owner & Holds(Cache[x][BlockAt(Directory[w].region, s)].state)
      endexists
    endexists
  endexists;
