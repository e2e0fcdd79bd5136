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

  SnpDepth: NumBlocks;
  RspInDepth: 2 * NumBlocks;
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

  ReqOp: enum { GETS, GETM, UPGRADE, PUTS, PUTE, PUTM };
  SnpOp: enum { INV, FWDGETS, FWDGETM, BACKINV };
  RspInOp: enum { INVACK, FWDACK, FWDDATA, WBDATA };
  Grant: enum { G_S, G_E, G_M };

  Format: enum { F_BLOCK, F_REGION };
  BlockState: enum { B_S, B_EM };
  TrackerKind: enum { K_REQ, K_EVICT_BLOCK, K_EVICT_REGION };
  Follow: enum { FO_NONE, FO_READSEND, FO_GRANTM, FO_FWD };
  WaitKind: enum { W_TRACKER, W_SET, W_FREE, W_READY };

  -- Data is tracked as whether a copy equals the last store
  Line: record
    st: CacheState;
    cur: boolean;
  end;

  ReqMsg: record
    op: ReqOp;
    blk: Block;
    cur: boolean;
  end;

  SnpMsg: record
    op: SnpOp;
    blk: Block;
    trk: Tracker;
    requester: Core;
  end;

  RspInMsg: record
    op: RspInOp;
    blk: Block;
    trk: Tracker;
    sent: boolean;
    cur: boolean;
  end;

  DataMsg: record
    valid: boolean;
    grant: Grant;
    cur: boolean;
    trk: Tracker;
  end;

  SnpQueue: record
    n: 0..SnpDepth;
    e: array [0..SnpDepth-1] of SnpMsg;
  end;

  RspInQueue: record
    n: 0..RspInDepth;
    e: array [0..RspInDepth-1] of RspInMsg;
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

  TrackerEntry: record
    active: boolean;
    kind: TrackerKind;
    blk: Block;
    reg: Region;
    requester: Core;
    grant: Grant;
    follow: Follow;
    compack: boolean;
    pending: array [Core] of boolean;
    owner: Core;
    tosend: array [Slot] of boolean;
    pendblk: array [Slot] of boolean;
    way: WayOpt;
  end;

  Parked: record
    core: Core;
    req: ReqMsg;
    wait: WaitKind;
    tid: Tracker;
  end;

  RetryQueue: record
    n: RetryIndex;
    e: array [0..RetryDepth-1] of Parked;
  end;

var
  Cache: array [Core] of array [Block] of Line;
  SnpCh: array [Core] of SnpQueue;
  RspInCh: array [Core] of RspInQueue;
  DataIn: array [Core] of array [Block] of DataMsg;
  LlcData: array [Block] of boolean;
  Dir: array [Way] of Entry;
  Trk: array [Tracker] of TrackerEntry;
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

function Holds(st: CacheState): boolean;
begin
  return st = C_S | st = C_E | st = C_M | st = C_SM;
end;

function Transient(st: CacheState): boolean;
begin
  return st = C_IS | st = C_IM | st = C_SM | st = C_PN | st = C_PC | st = C_PD;
end;

function HasData(st: CacheState): boolean;
begin
  return Holds(st) | st = C_PC | st = C_PD;
end;

-- Queue operations

procedure PushSnp(c: Core; op: SnpOp; b: Block; t: Tracker; r: Core);
var m: SnpMsg;
begin
  undefine m;
  m.op := op;
  m.blk := b;
  m.trk := t;
  if op = FWDGETS | op = FWDGETM then
    m.requester := r;
  endif;
  assert SnpCh[c].n < SnpDepth "snoop channel overflow";
  SnpCh[c].e[SnpCh[c].n] := m;
  SnpCh[c].n := SnpCh[c].n + 1;
end;

procedure PopSnp(c: Core);
begin
  for i: 0..SnpDepth-2 do
    if i + 1 < SnpCh[c].n then
      SnpCh[c].e[i] := SnpCh[c].e[i + 1];
    endif;
  end;
  SnpCh[c].n := SnpCh[c].n - 1;
  undefine SnpCh[c].e[SnpCh[c].n];
end;

procedure PushRspIn(c: Core; op: RspInOp; b: Block; t: Tracker; sent: boolean; cur: boolean);
var m: RspInMsg;
begin
  undefine m;
  m.op := op;
  m.blk := b;
  m.trk := t;
  if op = FWDACK then
    m.sent := sent;
  endif;
  if op = FWDDATA | op = WBDATA then
    m.cur := cur;
  endif;
  assert RspInCh[c].n < RspInDepth "response-in channel overflow";
  RspInCh[c].e[RspInCh[c].n] := m;
  RspInCh[c].n := RspInCh[c].n + 1;
end;

procedure PopRspIn(c: Core);
begin
  for i: 0..RspInDepth-2 do
    if i + 1 < RspInCh[c].n then
      RspInCh[c].e[i] := RspInCh[c].e[i + 1];
    endif;
  end;
  RspInCh[c].n := RspInCh[c].n - 1;
  undefine RspInCh[c].e[RspInCh[c].n];
end;

procedure SendData(c: Core; b: Block; g: Grant; cur: boolean; t: Tracker);
begin
  assert !DataIn[c][b].valid "second Data in flight to one core for one block";
  DataIn[c][b].valid := true;
  DataIn[c][b].grant := g;
  DataIn[c][b].cur := cur;
  DataIn[c][b].trk := t;
end;

-- The LLC bank executes commands for a block in order, so a command takes
-- effect when it is sent. Data sampled early is made stale by later stores.
procedure PushWrite(b: Block; cur: boolean);
begin
  LlcData[b] := cur;
end;

procedure PushReadSend(b: Block; c: Core; g: Grant; t: Tracker);
begin
  SendData(c, b, g, LlcData[b], t);
end;

-- Directory lookups

function TrackWay(b: Block): WayOpt;
begin
  for w: Way do
    if Dir[w].valid then
      if Dir[w].fmt = F_BLOCK then
        if Dir[w].blk = b then
          return w;
        endif;
      else
        if Dir[w].reg = RegionOf(b) then
          if Dir[w].pres[SlotOf(b)] then
            return w;
          endif;
        endif;
      endif;
    endif;
  end;
  return NumWays;
end;

function OwnWay(c: Core; r: Region): WayOpt;
begin
  for w: Way do
    if Dir[w].valid then
      if Dir[w].fmt = F_REGION then
        if Dir[w].reg = r & Dir[w].owner = c then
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
    if !Dir[w].valid then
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
    if Dir[w].pres[s] then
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
  if Dir[w].fmt = F_REGION then
    return Dir[w].owner = c;
  endif;
  if Dir[w].st = B_EM then
    return Dir[w].owner = c;
  endif;
  return false;
end;

function IsSharerRecord(w: WayOpt; c: Core): boolean;
begin
  if w = NumWays then
    return false;
  endif;
  if Dir[w].fmt = F_BLOCK then
    if Dir[w].st = B_S then
      return Dir[w].sharers[c];
    endif;
  endif;
  return false;
end;

-- Locks

function LocksBlock(t: Tracker; b: Block): boolean;
begin
  if !Trk[t].active then
    return false;
  endif;
  if Trk[t].kind = K_EVICT_REGION then
    return Trk[t].reg = RegionOf(b);
  endif;
  return Trk[t].blk = b;
end;

function BlockLocked(b: Block): boolean;
begin
  return exists t: Tracker do LocksBlock(t, b) endexists;
end;

function WayLocked(w: Way): boolean;
begin
  return exists t: Tracker do Trk[t].active & Trk[t].way = w endexists;
end;

function FreeTrackers(): 0..NumTrackers;
var n: 0..NumTrackers;
begin
  n := 0;
  for t: Tracker do
    if !Trk[t].active then
      n := n + 1;
    endif;
  end;
  return n;
end;

-- Snoop target still owes an acknowledgement
function SnoopPending(c: Core; b: Block): boolean;
begin
  return exists t: Tracker do
    Trk[t].active &
    ((Trk[t].kind != K_EVICT_REGION & Trk[t].blk = b & Trk[t].pending[c]) |
     (Trk[t].kind = K_EVICT_REGION & Trk[t].reg = RegionOf(b) & Trk[t].owner = c &
      Trk[t].pendblk[SlotOf(b)]))
  endexists;
end;

-- Decision planning

function EffectiveOp(c: Core; m: ReqMsg): ReqOp;
begin
  if m.op = UPGRADE & !IsSharerRecord(TrackWay(m.blk), c) then
    return GETM;
  endif;
  return m.op;
end;

-- An older waiting request for the same region
function OlderWaiting(m: ReqMsg; limit: RetryIndex): boolean;
begin
  for i: 0..RetryDepth-1 do
    if i < limit & i < Retry.n then
      if RegionOf(Retry.e[i].req.blk) = RegionOf(m.blk) then
        return true;
      endif;
    endif;
  end;
  return false;
end;

function Blocked(m: ReqMsg; limit: RetryIndex): boolean;
begin
  return BlockLocked(m.blk) | OlderWaiting(m, limit);
end;

-- The decision places a new entry and has no way of its own to reuse
function NeedsNewWay(c: Core; m: ReqMsg): boolean;
var op: ReqOp; tw: WayOpt; ow: WayOpt;
begin
  op := EffectiveOp(c, m);
  tw := TrackWay(m.blk);
  ow := OwnWay(c, RegionOf(m.blk));
  if op != GETS & op != GETM then
    return false;
  endif;
  if tw = NumWays then
    return ow = NumWays;
  endif;
  if Dir[tw].fmt = F_REGION & Dir[tw].owner != c & PresentCount(tw) > 1 then
    return op = GETS | ow = NumWays;
  endif;
  return false;
end;

function NeedsVictim(c: Core; m: ReqMsg): boolean;
begin
  return NeedsNewWay(c, m) & FirstInvalid() = NumWays;
end;

function VictimEligible(c: Core; m: ReqMsg; v: Way): boolean;
begin
  return Dir[v].valid & !WayLocked(v) & v != TrackWay(m.blk) & v != OwnWay(c, RegionOf(m.blk));
end;

function AnyVictim(c: Core; m: ReqMsg): boolean;
begin
  return exists v: Way do VictimEligible(c, m, v) endexists;
end;

-- Region entry that a block victim in EM folds into
function FoldWay(c: Core; m: ReqMsg; v: Way): WayOpt;
var o: Core; r: Region;
begin
  if !LazyMerge then
    return NumWays;
  endif;
  if Dir[v].fmt != F_BLOCK then
    return NumWays;
  endif;
  if Dir[v].st != B_EM then
    return NumWays;
  endif;
  o := Dir[v].owner;
  r := RegionOf(Dir[v].blk);
  for w: Way do
    if w != v & Dir[w].valid then
      if Dir[w].fmt = F_REGION then
        if Dir[w].reg = r & Dir[w].owner = o then
          if !WayLocked(w) & w != TrackWay(m.blk) & w != OwnWay(c, RegionOf(m.blk)) then
            return w;
          endif;
        endif;
      endif;
    endif;
  end;
  return NumWays;
end;

function MergeTargetBusy(c: Core; m: ReqMsg; v: Way): boolean;
var o: Core; r: Region;
begin
  if Dir[v].fmt != F_BLOCK then
    return false;
  endif;
  if Dir[v].st != B_EM then
    return false;
  endif;
  o := Dir[v].owner;
  r := RegionOf(Dir[v].blk);
  return exists w: Way do
    w != v & Dir[w].valid & Dir[w].fmt = F_REGION & Dir[w].reg = r & Dir[w].owner = o
  endexists & FoldWay(c, m, v) = NumWays;
end;

function TrackersNeeded(c: Core; m: ReqMsg; v: Way): 0..2;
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
function ChoiceOk(c: Core; m: ReqMsg; limit: RetryIndex; v: Way): boolean;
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
  undefine Dir[w];
  Dir[w].valid := false;
end;

procedure SetRegionEntry(w: Way; o: Core; b: Block);
begin
  undefine Dir[w];
  Dir[w].valid := true;
  Dir[w].fmt := F_REGION;
  Dir[w].owner := o;
  Dir[w].reg := RegionOf(b);
  for s: Slot do
    Dir[w].pres[s] := false;
  end;
  Dir[w].pres[SlotOf(b)] := true;
end;

procedure SetOwnedBlock(w: Way; o: Core; b: Block);
begin
  undefine Dir[w];
  Dir[w].valid := true;
  Dir[w].fmt := F_BLOCK;
  Dir[w].blk := b;
  Dir[w].st := B_EM;
  Dir[w].owner := o;
end;

procedure SetSharedPair(w: Way; o: Core; r: Core; b: Block);
begin
  undefine Dir[w];
  Dir[w].valid := true;
  Dir[w].fmt := F_BLOCK;
  Dir[w].blk := b;
  Dir[w].st := B_S;
  for x: Core do
    Dir[w].sharers[x] := (x = o | x = r);
  end;
end;

procedure ClearBit(w: Way; b: Block);
begin
  Dir[w].pres[SlotOf(b)] := false;
  if PresentCount(w) = 0 then
    ClearEntry(w);
  endif;
end;

procedure AllocTracker(var t: Tracker; kind: TrackerKind);
var found: boolean;
begin
  found := false;
  for x: Tracker do
    if !found & !Trk[x].active then
      t := x;
      found := true;
    endif;
  end;
  assert found "no free tracker";
  undefine Trk[t];
  Trk[t].active := true;
  Trk[t].kind := kind;
  Trk[t].way := NumWays;
  if kind != K_EVICT_REGION then
    for x: Core do
      Trk[t].pending[x] := false;
    end;
  endif;
end;

-- Evict or fold the entry in way v
procedure Evict(c: Core; m: ReqMsg; v: Way);
var fw: WayOpt; t: Tracker; b: Block;
begin
  fw := FoldWay(c, m, v);
  cover "merge target locked, victim evicted" MergeTargetBusy(c, m, v);
  if fw != NumWays then
    cover "fold of a block victim" true;
    Dir[fw].pres[SlotOf(Dir[v].blk)] := true;
    ClearEntry(v);
    return;
  endif;

  -- Block victim
  if Dir[v].fmt = F_BLOCK then
    b := Dir[v].blk;
    AllocTracker(t, K_EVICT_BLOCK);
    Trk[t].blk := b;
    if Dir[v].st = B_S then
      for x: Core do
        if Dir[v].sharers[x] then
          Trk[t].pending[x] := true;
          PushSnp(x, INV, b, t, x);
        endif;
      end;
    else
      Trk[t].pending[Dir[v].owner] := true;
      PushSnp(Dir[v].owner, BACKINV, b, t, Dir[v].owner);
    endif;
    ClearEntry(v);
    return;
  endif;

  -- Region victim, BackInvs leave paced
  cover "region victim whose region has a block locked by a request"
    exists x: Tracker do Trk[x].active & Trk[x].kind = K_REQ & RegionOf(Trk[x].blk) = Dir[v].reg endexists;
  AllocTracker(t, K_EVICT_REGION);
  Trk[t].reg := Dir[v].reg;
  Trk[t].owner := Dir[v].owner;
  for s: Slot do
    Trk[t].tosend[s] := Dir[v].pres[s];
    Trk[t].pendblk[s] := Dir[v].pres[s];
  end;
  ClearEntry(v);
end;

-- Way that takes a new entry
procedure PlaceWay(c: Core; m: ReqMsg; v: Way; var w: Way);
var fi: WayOpt;
begin
  fi := FirstInvalid();
  if fi = NumWays then
    Evict(c, m, v);
    w := v;
  else
    w := fi;
  endif;
end;

procedure ReqTracker(var t: Tracker; c: Core; b: Block);
begin
  AllocTracker(t, K_REQ);
  Trk[t].blk := b;
  Trk[t].requester := c;
  Trk[t].compack := true;
  Trk[t].follow := FO_NONE;
end;

-- Stores

procedure Store(c: Core; b: Block);
begin
  for x: Core do
    if HasData(Cache[x][b].st) then
      Cache[x][b].cur := false;
    endif;
    if DataIn[x][b].valid then
      DataIn[x][b].cur := false;
    endif;
    for i: 0..RspInDepth-1 do
      if i < RspInCh[x].n then
        if (RspInCh[x].e[i].op = FWDDATA | RspInCh[x].e[i].op = WBDATA) & RspInCh[x].e[i].blk = b then
          RspInCh[x].e[i].cur := false;
        endif;
      endif;
    end;
  end;
  for i: 0..RetryDepth-1 do
    if i < Retry.n then
      if Retry.e[i].req.op = PUTM & Retry.e[i].req.blk = b then
        Retry.e[i].req.cur := false;
      endif;
    endif;
  end;
  LlcData[b] := false;
  Cache[c][b].st := C_M;
  Cache[c][b].cur := true;
end;

-- Tracker retirement

procedure Wake(t: Tracker);
begin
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

procedure Retire(t: Tracker);
begin
  undefine Trk[t];
  Trk[t].active := false;
  Wake(t);
end;

-- Grants that need no data take effect when sent, and their CompAck when the
-- core installs the grant, since the lock holds the block until then

procedure GrantM(t: Tracker);
var c: Core; b: Block;
begin
  c := Trk[t].requester;
  b := Trk[t].blk;
  if Cache[c][b].st != C_SM then
    error "GrantM not expected in this state";
  endif;
  assert Cache[c][b].cur "Upgrade granted over stale data";
  Store(c, b);
  Trk[t].compack := false;
end;

procedure PutAck(c: Core; b: Block);
begin
  if Cache[c][b].st != C_PN & Cache[c][b].st != C_PC & Cache[c][b].st != C_PD then
    error "PutAck not expected in this state";
  endif;
  Cache[c][b].st := C_I;
  undefine Cache[c][b].cur;
end;

-- Decide a request atomically; its lock and tracker checks have passed
procedure Apply(c: Core; m: ReqMsg; v: Way);
var
  op: ReqOp;
  b: Block;
  tw: WayOpt;
  ow: WayOpt;
  o: Core;
  t: Tracker;
  w: Way;
  any: boolean;
begin
  op := EffectiveOp(c, m);
  b := m.blk;
  tw := TrackWay(b);
  ow := OwnWay(c, RegionOf(b));

  if m.op = UPGRADE & op = GETM then
    cover "Upgrade served as GetM" true;
    if tw != NumWays then
      cover "Upgrade served as GetM on an owned block" Dir[tw].fmt = F_REGION | Dir[tw].st = B_EM;
    endif;
  endif;

  switch op

  case GETS, GETM:
    if IsOwnerRecord(tw, c) then
      error "Get from the recorded owner";
    endif;
    ReqTracker(t, c, b);

    -- Nothing found, track as private
    if tw = NumWays then
      if ow != NumWays then
        Dir[ow].pres[SlotOf(b)] := true;
        w := ow;
      else
        PlaceWay(c, m, v, w);
        SetRegionEntry(w, c, b);
      endif;
      Trk[t].way := w;
      if op = GETS then
        PushReadSend(b, c, G_E, t);
      else
        PushReadSend(b, c, G_M, t);
      endif;

    -- Block entry in S
    elsif Dir[tw].fmt = F_BLOCK & Dir[tw].st = B_S then
      Trk[t].way := tw;
      if op = GETS then
        Dir[tw].sharers[c] := true;
        PushReadSend(b, c, G_S, t);
      else
        any := false;
        for x: Core do
          if x != c & Dir[tw].sharers[x] then
            Trk[t].pending[x] := true;
            PushSnp(x, INV, b, t, x);
            any := true;
          endif;
        end;
        SetOwnedBlock(tw, c, b);
        if any then
          Trk[t].follow := FO_READSEND;
          Trk[t].grant := G_M;
        else
          PushReadSend(b, c, G_M, t);
        endif;
      endif;

    -- Owned block entry or region bit
    else
      o := Dir[tw].owner;
      Trk[t].pending[o] := true;
      Trk[t].follow := FO_FWD;
      if op = GETS then
        Trk[t].grant := G_S;
        PushSnp(o, FWDGETS, b, t, c);
        if Dir[tw].fmt = F_BLOCK then
          SetSharedPair(tw, o, c, b);
          w := tw;
        else
          cover "demotion" true;
          cover "demotion while the owner's Put is in flight"
            Cache[o][b].st = C_PC | Cache[o][b].st = C_PD | Cache[o][b].st = C_PN;
          ClearBit(tw, b);
          if Dir[tw].valid then
            PlaceWay(c, m, v, w);
          else
            w := tw;
          endif;
          SetSharedPair(w, o, c, b);
        endif;
        Trk[t].way := w;
      else
        Trk[t].grant := G_M;
        PushSnp(o, FWDGETM, b, t, c);
        if Dir[tw].fmt = F_BLOCK then
          if ow != NumWays then
            ClearEntry(tw);
            Dir[ow].pres[SlotOf(b)] := true;
            w := ow;
          else
            SetRegionEntry(tw, c, b);
            w := tw;
          endif;
        else
          ClearBit(tw, b);
          if ow != NumWays then
            Dir[ow].pres[SlotOf(b)] := true;
            w := ow;
          elsif Dir[tw].valid then
            PlaceWay(c, m, v, w);
            SetRegionEntry(w, c, b);
          else
            w := tw;
            SetRegionEntry(w, c, b);
          endif;
        endif;
        Trk[t].way := w;
      endif;
    endif;

  case UPGRADE:
    ReqTracker(t, c, b);
    Trk[t].way := tw;
    any := false;
    for x: Core do
      if x != c & Dir[tw].sharers[x] then
        Trk[t].pending[x] := true;
        PushSnp(x, INV, b, t, x);
        any := true;
      endif;
    end;
    SetOwnedBlock(tw, c, b);
    if any then
      Trk[t].follow := FO_GRANTM;
    else
      GrantM(t);
      Retire(t);
    endif;

  case PUTS:
    if IsSharerRecord(tw, c) then
      Dir[tw].sharers[c] := false;
      if !(exists x: Core do Dir[tw].sharers[x] endexists) then
        ClearEntry(tw);
      endif;
    else
      cover "stale PutS" true;
    endif;
    PutAck(c, b);

  case PUTE, PUTM:
    if IsOwnerRecord(tw, c) then
      if Dir[tw].fmt = F_BLOCK then
        ClearEntry(tw);
      else
        ClearBit(tw, b);
      endif;
      if op = PUTM then
        PushWrite(b, m.cur);
      endif;
    else
      cover "stale PutE or PutM" true;
    endif;
    PutAck(c, b);
  endswitch;
end;

-- Retry queue

function ParkSlot(qi: RetryIndex): RetryIndex;
begin
  if qi = RetryDepth then
    return Retry.n;
  endif;
  return qi;
end;

procedure ParkEntry(c: Core; m: ReqMsg; qi: RetryIndex);
begin
  if qi = RetryDepth then
    assert Retry.n < RetryDepth "retry queue overflow";
    Retry.e[Retry.n].core := c;
    Retry.e[Retry.n].req := m;
    Retry.n := Retry.n + 1;
  endif;
end;

procedure ParkOn(c: Core; m: ReqMsg; qi: RetryIndex; t: Tracker);
var i: RetryIndex;
begin
  i := ParkSlot(qi);
  ParkEntry(c, m, qi);
  Retry.e[i].wait := W_TRACKER;
  Retry.e[i].tid := t;
end;

procedure ParkFor(c: Core; m: ReqMsg; qi: RetryIndex; kind: WaitKind);
var i: RetryIndex;
begin
  i := ParkSlot(qi);
  ParkEntry(c, m, qi);
  Retry.e[i].wait := kind;
  undefine Retry.e[i].tid;
end;

procedure RemoveRetry(qi: RetryIndex);
begin
  for i: 0..RetryDepth-2 do
    if i >= qi & i + 1 < Retry.n then
      Retry.e[i] := Retry.e[i + 1];
    endif;
  end;
  Retry.n := Retry.n - 1;
  undefine Retry.e[Retry.n];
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

function NewRequestsHeld(): boolean;
begin
  if OldestReady() != RetryDepth then
    return true;
  endif;
  if Retry.n > 0 then
    return Retry.e[0].wait = W_FREE;
  endif;
  return false;
end;

-- Decide, or park on the lock, the older entry, a way or a tracker
procedure Issue(c: Core; m: ReqMsg; qi: RetryIndex; v: Way);
var limit: RetryIndex; done: boolean;
begin
  if qi = RetryDepth then
    limit := Retry.n;
  else
    limit := qi;
  endif;

  -- Park on a lock
  done := false;
  for x: Tracker do
    if !done & LocksBlock(x, m.blk) then
      if Trk[x].kind = K_EVICT_REGION & (m.op = GETS | m.op = GETM) then
        cover "request meets its region as the chosen victim"
          (exists y: Core do y != c & y = Trk[x].owner endexists);
      endif;
      ParkOn(c, m, qi, x);
      done := true;
    endif;
  end;
  if done then
    return;
  endif;

  -- Park behind an older request for the region
  for i: 0..RetryDepth-1 do
    if !done & i < limit & i < Retry.n then
      if RegionOf(Retry.e[i].req.blk) = RegionOf(m.blk) then
        assert Retry.e[i].wait != W_READY "younger entry passed a ready one";
        if Retry.e[i].wait = W_TRACKER then
          ParkOn(c, m, qi, Retry.e[i].tid);
        else
          ParkFor(c, m, qi, Retry.e[i].wait);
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
    ParkFor(c, m, qi, W_SET);
    return;
  endif;

  -- Park when trackers are short
  if TrackersNeeded(c, m, v) > FreeTrackers() then
    ParkFor(c, m, qi, W_FREE);
    return;
  endif;

  if qi != RetryDepth then
    RemoveRetry(qi);
  endif;
  Apply(c, m, v);
end;

-- Tracker completion

procedure Progress(t: Tracker);
begin
  if Trk[t].kind = K_EVICT_REGION then
    if !(exists s: Slot do Trk[t].pendblk[s] endexists) then
      Retire(t);
    endif;
    return;
  endif;
  if exists x: Core do Trk[t].pending[x] endexists then
    return;
  endif;
  if Trk[t].kind = K_EVICT_BLOCK then
    Retire(t);
    return;
  endif;
  if Trk[t].follow = FO_READSEND then
    PushReadSend(Trk[t].blk, Trk[t].requester, Trk[t].grant, t);
    Trk[t].follow := FO_NONE;
    undefine Trk[t].grant;
  elsif Trk[t].follow = FO_GRANTM then
    GrantM(t);
    Trk[t].follow := FO_NONE;
  endif;
  assert Trk[t].follow = FO_NONE "forward still open with no acknowledgement due";
  if !Trk[t].compack then
    Retire(t);
  endif;
end;

-- Initial state

startstate
begin
  for c: Core do
    for b: Block do
      undefine Cache[c][b];
      Cache[c][b].st := C_I;
      undefine DataIn[c][b];
      DataIn[c][b].valid := false;
    end;
    undefine SnpCh[c];
    SnpCh[c].n := 0;
    undefine RspInCh[c];
    RspInCh[c].n := 0;
  end;
  for b: Block do
    LlcData[b] := true;
  end;
  for w: Way do
    ClearEntry(w);
  end;
  for t: Tracker do
    undefine Trk[t];
    Trk[t].active := false;
  end;
  undefine Retry;
  Retry.n := 0;
  Draining := false;
end;

-- Traffic limit of the model. A core sends one request or Put at a time, and
-- only while fewer than MaxOutstanding transactions run, counting evictions.
function MayRequest(c: Core): boolean;
var n: 0..NumCores + NumTrackers;
begin
  n := 0;
  for x: Core do
    if exists y: Block do Transient(Cache[x][y].st) endexists then
      if x = c then
        return false;
      endif;
      n := n + 1;
    endif;
  end;
  for t: Tracker do
    if Trk[t].active then
      if Trk[t].kind != K_REQ then
        n := n + 1;
      endif;
    endif;
  end;
  return n < MaxOutstanding;
end;

-- The block of the second region is only written, with GetM and PutM
function MayWrite(op: ReqOp; b: Block): boolean;
begin
  return b != WriteOnlyBlock | op = GETM | op = PUTM;
end;

-- Lines in use by a core, held or in transit
function LinesUsed(c: Core): 0..NumBlocks;
var n: 0..NumBlocks;
begin
  n := 0;
  for x: Block do
    if Cache[c][x].st != C_I then
      n := n + 1;
    endif;
  end;
  return n;
end;

procedure TakeAck(c: Core; m: RspInMsg);
var t: Tracker; b: Block; s: Slot;
begin
  t := m.trk;
  b := m.blk;
  if !Trk[t].active then
    error "acknowledgement for an idle tracker";
  endif;

  switch m.op

  case FWDACK:
    if Trk[t].kind != K_REQ | Trk[t].blk != b | !Trk[t].pending[c] | Trk[t].follow != FO_FWD then
      error "FwdAck not expected";
    endif;
    Trk[t].pending[c] := false;
    Trk[t].follow := FO_NONE;
    if !m.sent then
      PushReadSend(b, Trk[t].requester, Trk[t].grant, t);
    endif;
    undefine Trk[t].grant;

  case INVACK:
    if Trk[t].kind = K_EVICT_REGION then
      s := SlotOf(b);
      if Trk[t].reg != RegionOf(b) | Trk[t].owner != c | !Trk[t].pendblk[s] | Trk[t].tosend[s] then
        error "InvAck not expected";
      endif;
      Trk[t].pendblk[s] := false;
    else
      if Trk[t].blk != b | !Trk[t].pending[c] then
        error "InvAck not expected";
      endif;
      if Trk[t].kind = K_REQ then
        if Trk[t].follow = FO_FWD then
          error "InvAck for a forward";
        endif;
      endif;
      Trk[t].pending[c] := false;
    endif;

  else
    error "data message without its acknowledgement";
  endswitch;

  Progress(t);
end;

procedure CompAck(c: Core; b: Block; t: Tracker);
begin
  if !Trk[t].active then
    error "CompAck for an idle tracker";
  endif;
  if Trk[t].kind != K_REQ | Trk[t].blk != b | Trk[t].requester != c | !Trk[t].compack then
    error "CompAck not expected";
  endif;
  cover "CompAck ahead of the FwdAck" Trk[t].follow = FO_FWD;
  Trk[t].compack := false;
  Progress(t);
end;

-- Check a FwdData or WbData and write it to the LLC
procedure TakeData(c: Core; m: RspInMsg);
var t: Tracker; b: Block;
begin
  t := m.trk;
  b := m.blk;
  if !Trk[t].active then
    error "data for an idle tracker";
  endif;
  if m.op = FWDDATA then
    if Trk[t].kind != K_REQ | Trk[t].blk != b | !Trk[t].pending[c] | Trk[t].follow != FO_FWD then
      error "FwdData not expected";
    endif;
    if Trk[t].grant != G_S then
      error "FwdData for a FwdGetM";
    endif;
  elsif Trk[t].kind = K_EVICT_BLOCK then
    if Trk[t].blk != b | !Trk[t].pending[c] then
      error "WbData not expected";
    endif;
  elsif Trk[t].kind = K_EVICT_REGION then
    if Trk[t].reg != RegionOf(b) | Trk[t].owner != c | !Trk[t].pendblk[SlotOf(b)] |
       Trk[t].tosend[SlotOf(b)] then
      error "WbData not expected";
    endif;
  else
    error "WbData for a request tracker";
  endif;
  PushWrite(b, m.cur);
end;

-- Requests reach the home when they are sent. A request in the mesh and one
-- parked at the home are decided alike, and a parked one keeps its place.
function Req(op: ReqOp; b: Block): ReqMsg;
var m: ReqMsg;
begin
  undefine m;
  m.op := op;
  m.blk := b;
  return m;
end;

function MaySend(c: Core; op: ReqOp; b: Block): boolean;
begin
  return !Draining & !NewRequestsHeld() & MayRequest(c) & MayWrite(op, b);
end;

-- Core requests and Puts

ruleset c: Core; b: Block; v: Way do

  rule "GetS"
    Cache[c][b].st = C_I & LinesUsed(c) < CacheLines & MaySend(c, GETS, b) &
    ChoiceOk(c, Req(GETS, b), Retry.n, v)
  ==>
  begin
    Cache[c][b].st := C_IS;
    Issue(c, Req(GETS, b), RetryDepth, v);
  end;

  rule "GetM"
    Cache[c][b].st = C_I & LinesUsed(c) < CacheLines & MaySend(c, GETM, b) &
    ChoiceOk(c, Req(GETM, b), Retry.n, v)
  ==>
  begin
    Cache[c][b].st := C_IM;
    Issue(c, Req(GETM, b), RetryDepth, v);
  end;

  rule "Upgrade"
    Cache[c][b].st = C_S & MaySend(c, UPGRADE, b) & ChoiceOk(c, Req(UPGRADE, b), Retry.n, v)
  ==>
  begin
    Cache[c][b].st := C_SM;
    Issue(c, Req(UPGRADE, b), RetryDepth, v);
  end;

  rule "PutS"
    Cache[c][b].st = C_S & MaySend(c, PUTS, b) & v = 0
  ==>
  begin
    Cache[c][b].st := C_PN;
    undefine Cache[c][b].cur;
    Issue(c, Req(PUTS, b), RetryDepth, v);
  end;

  rule "PutE"
    Cache[c][b].st = C_E & MaySend(c, PUTE, b) & v = 0
  ==>
  begin
    Cache[c][b].st := C_PC;
    Issue(c, Req(PUTE, b), RetryDepth, v);
  end;

  rule "PutM"
    Cache[c][b].st = C_M & MaySend(c, PUTM, b) & v = 0
  ==>
  var m: ReqMsg;
  begin
    m := Req(PUTM, b);
    m.cur := Cache[c][b].cur;
    Cache[c][b].st := C_PD;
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
    if Cache[c][b].st = C_IS & DataIn[c][b].grant = G_S then
      Cache[c][b].st := C_S;
    elsif Cache[c][b].st = C_IS & DataIn[c][b].grant = G_E then
      Cache[c][b].st := C_E;
    elsif Cache[c][b].st = C_IM & DataIn[c][b].grant = G_M then
      Cache[c][b].st := C_M;
    else
      error "Data not expected in this state";
    endif;
    Cache[c][b].cur := DataIn[c][b].cur;
    t := DataIn[c][b].trk;
    undefine DataIn[c][b];
    DataIn[c][b].valid := false;
    if Cache[c][b].st = C_M then
      assert Cache[c][b].cur "GetM returned stale data";
      Store(c, b);
    endif;
    CompAck(c, b, t);
  end;
end;

-- Snoops

ruleset c: Core do
  rule "receive snoop"
    SnpCh[c].n > 0
  ==>
  var m: SnpMsg; b: Block; st: CacheState; dirinv: boolean;
  begin
    m := SnpCh[c].e[0];
    b := m.blk;
    st := Cache[c][b].st;
    PopSnp(c);
    dirinv := Trk[m.trk].kind != K_REQ;

    switch m.op

    case INV:
      cover "Upgrade crossing an Inv" st = C_SM;
      cover "Inv to a core that no longer holds the block" st = C_I | st = C_IS | st = C_IM;
      cover "PutS crossing a directory-induced Inv" st = C_PN & dirinv;
      switch st
      case C_S:
        Cache[c][b].st := C_I;
        undefine Cache[c][b].cur;
      case C_SM:
        Cache[c][b].st := C_IM;
        undefine Cache[c][b].cur;
      case C_I, C_IS, C_IM:
      case C_PN, C_PC:
        Cache[c][b].st := C_PN;
        undefine Cache[c][b].cur;
      else
        error "Inv to a core that holds the block in E or M";
      endswitch;
      PushRspIn(c, INVACK, b, m.trk, false, false);

    case BACKINV:
      cover "PutM crossing a directory-induced BackInv" st = C_PD;
      cover "PutE crossing a directory-induced BackInv" st = C_PC;
      switch st
      case C_M:
        PushRspIn(c, WBDATA, b, m.trk, false, Cache[c][b].cur);
        Cache[c][b].st := C_I;
        undefine Cache[c][b].cur;
      case C_PD:
        PushRspIn(c, WBDATA, b, m.trk, false, Cache[c][b].cur);
        Cache[c][b].st := C_PN;
        undefine Cache[c][b].cur;
      case C_E, C_S:
        Cache[c][b].st := C_I;
        undefine Cache[c][b].cur;
      case C_PC:
        Cache[c][b].st := C_PN;
        undefine Cache[c][b].cur;
      case C_PN:
      else
        error "BackInv not expected in this state";
      endswitch;
      PushRspIn(c, INVACK, b, m.trk, false, false);

    case FWDGETS:
      cover "PutE crossing FwdGetS" st = C_PC;
      cover "PutM crossing FwdGetS" st = C_PD;
      switch st
      case C_E:
        SendData(m.requester, b, G_S, Cache[c][b].cur, m.trk);
        Cache[c][b].st := C_S;
        PushRspIn(c, FWDACK, b, m.trk, true, false);
      case C_M:
        SendData(m.requester, b, G_S, Cache[c][b].cur, m.trk);
        PushRspIn(c, FWDDATA, b, m.trk, false, Cache[c][b].cur);
        Cache[c][b].st := C_S;
        PushRspIn(c, FWDACK, b, m.trk, true, false);
      case C_PD:
        SendData(m.requester, b, G_S, Cache[c][b].cur, m.trk);
        PushRspIn(c, FWDDATA, b, m.trk, false, Cache[c][b].cur);
        Cache[c][b].st := C_PC;
        PushRspIn(c, FWDACK, b, m.trk, true, false);
      case C_PC, C_PN:
        PushRspIn(c, FWDACK, b, m.trk, false, false);
      else
        error "FwdGetS not expected in this state";
      endswitch;

    case FWDGETM:
      cover "PutE crossing FwdGetM" st = C_PC;
      cover "PutM crossing FwdGetM" st = C_PD;
      switch st
      case C_E, C_M:
        SendData(m.requester, b, G_M, Cache[c][b].cur, m.trk);
        Cache[c][b].st := C_I;
        undefine Cache[c][b].cur;
        PushRspIn(c, FWDACK, b, m.trk, true, false);
      case C_PD:
        SendData(m.requester, b, G_M, Cache[c][b].cur, m.trk);
        Cache[c][b].st := C_PN;
        undefine Cache[c][b].cur;
        PushRspIn(c, FWDACK, b, m.trk, true, false);
      case C_PC, C_PN:
        Cache[c][b].st := C_PN;
        undefine Cache[c][b].cur;
        PushRspIn(c, FWDACK, b, m.trk, false, false);
      else
        error "FwdGetM not expected in this state";
      endswitch;
    endswitch;
  end;

end;

-- Home: retries, acknowledgements, pacing

ruleset v: Way do
  rule "retry oldest ready"
    OldestReady() != RetryDepth &
    ChoiceOk(Retry.e[OldestReady()].core, Retry.e[OldestReady()].req, OldestReady(), v)
  ==>
  var i: RetryIndex;
  begin
    i := OldestReady();
    Issue(Retry.e[i].core, Retry.e[i].req, i, v);
  end;
end;

-- Data is written before the acknowledgement behind it counts. Both leave the
-- core back to back on one channel, so they are taken in one step.
ruleset c: Core do
  rule "receive acknowledgement"
    RspInCh[c].n > 0
  ==>
  var m: RspInMsg; a: RspInMsg;
  begin
    m := RspInCh[c].e[0];
    PopRspIn(c);
    if m.op = FWDDATA | m.op = WBDATA then
      TakeData(c, m);
      assert RspInCh[c].n > 0 "data message without its acknowledgement";
      a := RspInCh[c].e[0];
      PopRspIn(c);
      assert a.trk = m.trk & a.blk = m.blk & (a.op = FWDACK | a.op = INVACK)
        "data message followed by another message";
      TakeAck(c, a);
    else
      TakeAck(c, m);
    endif;
  end;
end;

ruleset t: Tracker do
  rule "send paced BackInv"
    Trk[t].active & Trk[t].kind = K_EVICT_REGION & exists s: Slot do Trk[t].tosend[s] endexists
  ==>
  var done: boolean;
  begin
    done := false;
    for s: Slot do
      if !done & Trk[t].tosend[s] then
        Trk[t].tosend[s] := false;
        PushSnp(Trk[t].owner, BACKINV, BlockAt(Trk[t].reg, s), t, Trk[t].owner);
        done := true;
      endif;
    end;
  end;
end;

-- Progress. New requests stop at any moment, and every transaction must then
-- finish. A state with nothing left to fire short of quiescence is a deadlock.

function Quiescent(): boolean;
begin
  return Retry.n = 0 &
    (forall t: Tracker do !Trk[t].active endforall) &
    (forall x: Core do
       SnpCh[x].n = 0 & RspInCh[x].n = 0 &
       forall b: Block do
         !DataIn[x][b].valid & !Transient(Cache[x][b].st)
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
        x != y & (Cache[x][b].st = C_E | Cache[x][b].st = C_M) -> !Holds(Cache[y][b].st)
      endforall
    endforall
  endforall;

invariant "every load returns the last store"
  forall b: Block do
    forall x: Core do
      Holds(Cache[x][b].st) -> Cache[x][b].cur
    endforall
  endforall;

invariant "tracking is a superset of cache contents"
  forall b: Block do
    forall x: Core do
      Holds(Cache[x][b].st) ->
        (IsSharerRecord(TrackWay(b), x) | IsOwnerRecord(TrackWay(b), x) | SnoopPending(x, b)) &
        ((Cache[x][b].st = C_E | Cache[x][b].st = C_M) ->
          (IsOwnerRecord(TrackWay(b), x) | SnoopPending(x, b)))
    endforall
  endforall;

invariant "a region bit is set only for a block its owner holds alone"
  forall w: Way do
    Dir[w].valid & Dir[w].fmt = F_REGION ->
      forall s: Slot do
        Dir[w].pres[s] ->
          BlockExists(Dir[w].reg, s) &
          forall x: Core do
            x != Dir[w].owner & Holds(Cache[x][BlockAt(Dir[w].reg, s)].st) ->
              SnoopPending(x, BlockAt(Dir[w].reg, s))
          endforall
      endforall
  endforall;

invariant "a block is tracked by at most one entry"
  forall b: Block do
    forall w: Way do
      forall u: Way do
        w != u & Dir[w].valid & Dir[u].valid ->
          !((Dir[w].fmt = F_BLOCK & Dir[w].blk = b) |
            (Dir[w].fmt = F_REGION & Dir[w].reg = RegionOf(b) & Dir[w].pres[SlotOf(b)])) |
          !((Dir[u].fmt = F_BLOCK & Dir[u].blk = b) |
            (Dir[u].fmt = F_REGION & Dir[u].reg = RegionOf(b) & Dir[u].pres[SlotOf(b)]))
      endforall
    endforall
  endforall;

invariant "one region entry per region and owner"
  forall w: Way do
    forall u: Way do
      w != u & Dir[w].valid & Dir[u].valid & Dir[w].fmt = F_REGION & Dir[u].fmt = F_REGION ->
        Dir[w].reg != Dir[u].reg | Dir[w].owner != Dir[u].owner
    endforall
  endforall;

invariant "no two trackers hold one block"
  forall t: Tracker do
    forall u: Tracker do
      t != u & Trk[t].active & Trk[u].active & Trk[t].kind != K_EVICT_REGION &
      Trk[u].kind != K_EVICT_REGION -> Trk[t].blk != Trk[u].blk
    endforall
  endforall;

invariant "a request tracker locks the way that tracks its block"
  forall t: Tracker do
    Trk[t].active & Trk[t].kind = K_REQ -> Trk[t].way = TrackWay(Trk[t].blk)
  endforall;

cover "a holder that the record no longer shows, its snoop pending"
  exists b: Block do
    exists x: Core do
      Holds(Cache[x][b].st) & !IsSharerRecord(TrackWay(b), x) & !IsOwnerRecord(TrackWay(b), x)
    endexists
  endexists;

cover "a region bit for a block another core still holds, its snoop pending"
  exists w: Way do
    Dir[w].valid & Dir[w].fmt = F_REGION &
    exists s: Slot do
      Dir[w].pres[s] &
      exists x: Core do
        x != Dir[w].owner & Holds(Cache[x][BlockAt(Dir[w].reg, s)].st)
      endexists
    endexists
  endexists;
