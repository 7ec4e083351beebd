-- Slice tag pipeline model

const
  CoreCount: 2;
  AddressCount: 2;
  WayCount: 2;
  TrackerCount: 2;
  InFlight: 2;
  RequestBudget: 3;
  DeletedWay: 1;
  BypassDepth: 4;
  EntryCount: 2;
  PendingCount: 2;
  ToCoreDepth: 3;

type
  Core: 0..CoreCount-1;
  Address: 0..AddressCount-1;
  Way: 0..WayCount-1;
  Tracker: 0..TrackerCount-1;

  -- unit TrackerCount is the maintenance tracker
  Unit: 0..TrackerCount;
  Entry: 0..EntryCount-1;
  Pending: 0..PendingCount-1;
  Stage: 1..5;

  -- a data item is true while it holds the latest write of its line
  Value: boolean;

  CoreVector: array[Core] of boolean;
  UnitVector: array[Unit] of boolean;
  WayRow: array[Way] of boolean;

  RequestOp: enum {ReadShared, ReadUnique, WriteBack, Evict, Delete};
  ToCoreOp: enum {DataShared, DataExclusive, DataUnique, Comp, Pull,
                  SnpShared, SnpInvalidate};
  FromCoreOp: enum {SnpAck, SnpAckData, CompAck, CompAckData, WriteData};

  ToCore: record
    op: ToCoreOp;
    addr: Address;
    unit: Unit;
    data: Value;
    noalloc: boolean;
  end;

  LineState: enum {I, S, E, M};
  Waiting: enum {Quiet, WaitShared, WaitUnique, WaitWriteBack, WaitEvict,
                 HoldNoAllocate};

  CoreLine: record
    state: LineState;
    pending: Waiting;
    data: Value;
    pulled: boolean;
    unit: Unit;
  end;

  DirMode: enum {DirNone, DirOwner, DirPool, DirCluster};

  TagEntry: record
    valid: boolean;
    addr: Address;
    dirty: boolean;
    mode: DirMode;
    owner: Core;
  end;

  PoolEntry: record
    busy: boolean;
    sharers: CoreVector;
  end;

  -- rows an operation read, later merged with the bypass
  View: record
    tags: array[Way] of TagEntry;
    deleted: WayRow;
    pool: PoolEntry;
  end;

  -- whole rows that an operation writes at S4
  WriteRecord: record
    tagWrite: boolean;
    tagWay: Way;
    tag: TagEntry;
    deletedWrite: boolean;
    deleted: WayRow;
    poolWrite: boolean;
    pool: PoolEntry;
  end;

  SnoopKind: enum {Share, Invalidate};

  Pass: enum {Lookup, Write, Complete, Fill, DeleteMark, DeleteTake,
              DeleteFlush};

  -- S4 and S5 work decided at S3
  Action: record
    readWay: boolean;
    writeWay: boolean;
    way: Way;
    writeData: Value;
    axiRead: boolean;
    victimToEntry: boolean;
    entry: Entry;
    respond: boolean;
    response: ToCoreOp;
    fromBuffer: boolean;
    snoop: boolean;
    snoopOp: SnoopKind;
    snoopAddr: Address;
    targets: CoreVector;
    entryFull: boolean;
    entryFree: boolean;
    entryData: Value;
    pull: boolean;
    retire: boolean;
    data: Value;
  end;

  StageLatch: record
    valid: boolean;
    unit: Unit;
    pass: Pass;
    view: View;
    victimMatch: UnitVector;
    writeMatch: boolean;
    write: WriteRecord;
    action: Action;
  end;

  Sleep: enum {Awake, OnUnit, OnWrite, OnEntry};

  TrackerEntry: record
    active: boolean;
    op: RequestOp;
    core: Core;
    addr: Address;
    age: 0..TrackerCount;
    linked: boolean;
    pred: Unit;
    pass: Pass;
    needPass: boolean;
    inPass: boolean;
    sleep: Sleep;
    sleepUnit: Unit;
    pulled: boolean;
    pullData: Value;
    credit: boolean;
    holds: boolean;
    way: Way;
    victim: boolean;
    victimAddr: Address;
    noalloc: boolean;
    exact: boolean;
    acks: CoreVector;
    ackDirty: boolean;
    ackData: Value;
    memWait: boolean;
    buffer: Value;
    reserved: boolean;
    entry: Entry;
    axiSent: boolean;
    compAck: boolean;
    fresh: boolean;
    ahead: UnitVector;
  end;

  EntryState: enum {EntryFree, EntryReserved, EntryFull};

  WritebackEntry: record
    state: EntryState;
    deletion: boolean;
    addr: Address;
    data: Value;
  end;

  PendingWrite: record
    valid: boolean;
    addr: Address;
    data: Value;
  end;

var
  cores: array[Core] of array[Address] of CoreLine;
  toCore: array[Core] of record
            count: 0..ToCoreDepth;
            entry: array[0..ToCoreDepth-1] of ToCore;
          end;

  tags: array[Way] of TagEntry;
  data: array[Way] of Value;
  deleted: WayRow;
  pool: PoolEntry;
  poolFree: boolean;
  units: array[Unit] of TrackerEntry;
  entries: array[Entry] of WritebackEntry;
  pending: array[Pending] of PendingWrite;
  memory: array[Address] of Value;
  pipe: array[Stage] of StageLatch;
  history: array[0..1] of WriteRecord;
  preferIngress: boolean;
  deletionIssued: boolean;
  issued: 0..RequestBudget;
  idle: boolean;

-- Channel helpers

procedure SendToCore(c: Core; op: ToCoreOp; a: Address; u: Unit;
                     hasData: boolean; d: Value; noalloc: boolean);
begin
  alias q: toCore[c] do
    assert q.count < ToCoreDepth "core queue depth exceeded";
    q.entry[q.count].op := op;
    q.entry[q.count].addr := a;
    q.entry[q.count].unit := u;
    q.entry[q.count].noalloc := noalloc;
    if hasData then
      q.entry[q.count].data := d;
    end;
    q.count := q.count + 1;
  end;
end;

procedure PopToCore(c: Core);
begin
  alias q: toCore[c] do
    for i: 0..ToCoreDepth-1 do
      if i < ToCoreDepth - 1 then
        q.entry[i] := q.entry[i+1];
      end;
    end;
    undefine q.entry[ToCoreDepth-1];
    q.count := q.count - 1;
  end;
end;

-- Core helpers

function Readable(c: Core; a: Address): boolean;
begin
  return cores[c][a].state != I
       & (cores[c][a].pending = Quiet | cores[c][a].pending = HoldNoAllocate);
end;

function Writable(c: Core; a: Address): boolean;
begin
  return (cores[c][a].state = E | cores[c][a].state = M)
       & (cores[c][a].pending = Quiet | cores[c][a].pending = HoldNoAllocate);
end;

function Busy(): 0..CoreCount * AddressCount;
var n: 0..CoreCount * AddressCount;
begin
  n := 0;
  for c: Core do
    for a: Address do
      if cores[c][a].pending != Quiet then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function CanIssue(c: Core): boolean;
begin
  return Busy() < InFlight & issued < RequestBudget
       & forall a: Address do cores[c][a].pending = Quiet end;
end;

-- Directory helpers

function Covers(t: TagEntry; p: PoolEntry; c: Core): boolean;
begin
  switch t.mode
  case DirNone:
    return false;
  case DirOwner:
    return t.owner = c;
  case DirPool:
    return p.sharers[c];
  case DirCluster:
    -- both cores sit in one cluster
    return true;
  end;
end;

function Hits(v: View; a: Address): boolean;
begin
  return exists w: Way do v.tags[w].valid & v.tags[w].addr = a end;
end;

function WayOf(v: View; a: Address): Way;
begin
  for w: Way do
    if v.tags[w].valid & v.tags[w].addr = a then
      return w;
    end;
  end;
  error "WayOf called on a miss";
end;

function AnyOwed(owed: CoreVector): boolean;
begin
  return exists c: Core do owed[c] end;
end;

-- Read the set's rows from the arrays
function CurrentView(): View;
var v: View;
begin
  v.tags := tags;
  v.deleted := deleted;
  v.pool := pool;
  return v;
end;

procedure Merge(var v: View; w: WriteRecord);
begin
  if w.tagWrite then
    v.tags[w.tagWay] := w.tag;
  end;
  if w.deletedWrite then
    v.deleted := w.deleted;
  end;
  if w.poolWrite then
    v.pool := w.pool;
  end;
end;

procedure ClearWrite(var w: WriteRecord);
begin
  undefine w;
  w.tagWrite := false;
  w.deletedWrite := false;
  w.poolWrite := false;
end;

procedure ClearAction(var x: Action);
begin
  undefine x;
  x.readWay := false;
  x.writeWay := false;
  x.axiRead := false;
  x.victimToEntry := false;
  x.respond := false;
  x.snoop := false;
  x.pull := false;
  x.retire := false;
  x.entryFull := false;
  x.entryFree := false;
  for c: Core do
    x.targets[c] := false;
  end;
end;

procedure ClearLatch(var l: StageLatch);
begin
  undefine l;
  l.valid := false;
end;

-- Writeback entries and pending writes

function FreeEntry(deletion: boolean): boolean;
begin
  return exists e: Entry do
           entries[e].state = EntryFree & entries[e].deletion = deletion
         end;
end;

function PickEntry(deletion: boolean): Entry;
begin
  for e: Entry do
    if entries[e].state = EntryFree & entries[e].deletion = deletion then
      return e;
    end;
  end;
  error "no free writeback entry";
end;

function WriteInFlight(a: Address): boolean;
begin
  return (exists e: Entry do
            entries[e].state != EntryFree & entries[e].addr = a
          end)
       | (exists p: Pending do pending[p].valid & pending[p].addr = a end);
end;

function ReadMemory(a: Address): Value;
begin
  for p: Pending do
    if pending[p].valid & pending[p].addr = a then
      return pending[p].data;
    end;
  end;
  for e: Entry do
    if entries[e].state = EntryFull & entries[e].addr = a then
      return entries[e].data;
    end;
  end;
  return memory[a];
end;

-- Tracker helpers

function ActiveCount(): 0..TrackerCount + 1;
var n: 0..TrackerCount + 1;
begin
  n := 0;
  for u: Unit do
    if units[u].active then
      n := n + 1;
    end;
  end;
  return n;
end;

function IsTail(u: Unit): boolean;
begin
  return !exists k: Unit do
            units[k].active & units[k].linked & units[k].pred = u
          end;
end;

function PassReady(u: Unit): boolean;
begin
  alias t: units[u] do
    if !t.active | !t.needPass | t.inPass | t.linked | t.sleep != Awake then
      return false;
    end;
    switch t.pass
    case Lookup:
      return true;
    case Write:
      return t.pulled;
    case Complete, DeleteFlush:
      return !AnyOwed(t.acks);
    case Fill:
      return !t.memWait & !AnyOwed(t.acks);
    else
      return true;
    end;
  end;
end;

function OwnedBy(w: Way; c: Core): boolean;
begin
  return tags[w].valid & tags[w].mode = DirOwner & tags[w].owner = c;
end;

procedure CheckOrder(u: Unit);
begin
  for k: Unit do
    if units[u].ahead[k] & units[k].active & units[k].fresh then
      error "a request took effect ahead of an older one on its line";
    end;
  end;
end;

procedure WakeUnitSleepers(r: Unit);
begin
  for k: Unit do
    if units[k].active & units[k].sleep = OnUnit & units[k].sleepUnit = r then
      units[k].sleep := Awake;
      undefine units[k].sleepUnit;
    end;
  end;
end;

procedure WakeWriteSleepers(a: Address);
begin
  for k: Unit do
    if units[k].active & units[k].sleep = OnWrite & units[k].addr = a then
      units[k].sleep := Awake;
    end;
  end;

  -- a write that ends between S1 and S3 no longer counts
  for s: Stage do
    if s <= 3 & pipe[s].valid & !isundefined(units[pipe[s].unit].addr)
     & units[pipe[s].unit].addr = a then
      pipe[s].writeMatch := false;
    end;
  end;
end;

-- Each freed entry wakes the oldest resource sleeper
procedure WakeEntrySleeper();
var best: Unit; found: boolean;
begin
  found := false;
  for k: Unit do
    if units[k].active & units[k].sleep = OnEntry
     & (!found | units[k].age < units[best].age) then
      best := k;
      found := true;
    end;
  end;
  if found then
    units[best].sleep := Awake;
  end;
end;

procedure Retire(r: Unit);
begin
  assert !units[r].reserved "tracker retired with a writeback entry";
  for k: Unit do
    if units[k].active & k != r then
      if units[k].linked & units[k].pred = r then
        units[k].linked := false;
        undefine units[k].pred;
      end;
      units[k].ahead[r] := false;
      if units[k].age > units[r].age then
        units[k].age := units[k].age - 1;
      end;
    end;
  end;
  WakeUnitSleepers(r);

  -- a retirement between S1 and S3 clears the match against it
  for s: Stage do
    if s >= 1 & s <= 3 & pipe[s].valid then
      pipe[s].victimMatch[r] := false;
    end;
  end;

  undefine units[r];
  units[r].active := false;
end;

procedure Respond(u: Unit; op: ToCoreOp; d: Value);
begin
  alias t: units[u] do
    SendToCore(t.core, op, t.addr, u, op != Comp, d, t.noalloc);
  end;
end;

-- Mark every copy of a line stale after a store
procedure Stale(var d: Value);
begin
  if !isundefined(d) then
    d := false;
  end;
end;

function UnitLine(u: Unit; a: Address): boolean;
begin
  return units[u].active & !isundefined(units[u].addr) & units[u].addr = a;
end;

procedure MarkStale(a: Address);
begin
  memory[a] := false;
  for p: Pending do
    if pending[p].valid & pending[p].addr = a then
      pending[p].data := false;
    end;
  end;
  for e: Entry do
    if entries[e].state != EntryFree & entries[e].addr = a then
      Stale(entries[e].data);
    end;
  end;
  for w: Way do
    if tags[w].valid & tags[w].addr = a then
      data[w] := false;
    end;
  end;
  for c: Core do
    Stale(cores[c][a].data);
    for i: 0..ToCoreDepth-1 do
      if i < toCore[c].count & toCore[c].entry[i].addr = a then
        Stale(toCore[c].entry[i].data);
      end;
    end;
  end;
  for u: Unit do
    if UnitLine(u, a) then
      Stale(units[u].pullData);
      Stale(units[u].buffer);
    end;
    if units[u].active & !isundefined(units[u].ackData)
     & (units[u].victim & units[u].victimAddr = a
        | !units[u].victim & UnitLine(u, a)) then
      Stale(units[u].ackData);
    end;
  end;
  for s: Stage do
    if pipe[s].valid & UnitLine(pipe[s].unit, a) then
      Stale(pipe[s].action.data);
      Stale(pipe[s].action.writeData);
      Stale(pipe[s].action.entryData);
    end;
  end;
end;

-- S3 decisions

procedure SleepOn(var l: StageLatch; kind: Sleep; k: Unit);
begin
  alias t: units[l.unit] do
    t.sleep := kind;
    if kind = OnUnit then
      t.sleepUnit := k;
    end;
    t.needPass := true;
  end;
end;

function DeletedNow(w: Way): boolean;
begin
  if pipe[4].valid & pipe[4].write.deletedWrite then
    return pipe[4].write.deleted[w];
  end;
  return deleted[w];
end;

function HeldBy(w: Way; u: Unit): boolean;
begin
  return exists k: Unit do
           k != u & units[k].active & units[k].holds & units[k].way = w
         end;
end;

-- A request to the way's line is active
function InUse(v: View; w: Way; u: Unit): boolean;
begin
  return v.tags[w].valid
       & exists k: Unit do
           k != u & units[k].active & units[k].op != Delete
           & units[k].addr = v.tags[w].addr
         end;
end;

function Holder(w: Way; u: Unit): Unit;
begin
  for k: Unit do
    if k != u & units[k].active & units[k].holds & units[k].way = w then
      return k;
    end;
  end;
  error "no holder";
end;

procedure WriteTag(var l: StageLatch; w: Way; e: TagEntry);
begin
  l.write.tagWrite := true;
  l.write.tagWay := w;
  l.write.tag := e;
end;

-- The free list changes at the S3 commit, ahead of the S4 write of the entry,
-- so a credit granted in between never finds the entry taken
procedure WritePool(var l: StageLatch; p: PoolEntry);
begin
  l.write.poolWrite := true;
  l.write.pool := p;
  poolFree := !p.busy;
end;

function EmptyPool(): PoolEntry;
var p: PoolEntry;
begin
  p.busy := false;
  for c: Core do
    p.sharers[c] := false;
  end;
  return p;
end;

procedure SnoopAll(var l: StageLatch; e: TagEntry; p: PoolEntry; skip: boolean;
                   requester: Core; op: SnoopKind; a: Address);
begin
  alias t: units[l.unit] do
    for c: Core do
      t.acks[c] := Covers(e, p, c) & !(skip & c = requester);
      l.action.targets[c] := t.acks[c];
    end;
    if AnyOwed(t.acks) then
      l.action.snoop := true;
      l.action.snoopOp := op;
      l.action.snoopAddr := a;
    end;
  end;
end;

procedure Answer(var l: StageLatch; op: ToCoreOp; w: Way);
begin
  l.action.respond := true;
  l.action.response := op;
  l.action.readWay := true;
  l.action.way := w;
  units[l.unit].compAck := true;
end;

procedure AnswerWith(var l: StageLatch; op: ToCoreOp; d: Value);
begin
  l.action.respond := true;
  l.action.response := op;
  l.action.data := d;
  units[l.unit].compAck := true;
end;

procedure DecideLookup(var l: StageLatch; v: View; choice: Way;
                       evictionFree: boolean);
var
  w: Way; e: TagEntry; p: PoolEntry; hit: boolean; found: boolean;
  invalid: boolean; needEntry: boolean; n: Entry;
begin
  alias t: units[l.unit] do

    -- sleep behind a victim being evicted, whether seen at S1 or in S4 and S5
    for k: Unit do
      if l.victimMatch[k] then
        SleepOn(l, OnUnit, k);
        return;
      end;
    end;
    for s: Stage do
      if s >= 4 & pipe[s].valid & units[pipe[s].unit].active
       & units[pipe[s].unit].victim
       & units[pipe[s].unit].victimAddr = t.addr then
        SleepOn(l, OnUnit, pipe[s].unit);
        return;
      end;
    end;

    -- sleep behind a memory write of the line
    if l.writeMatch then
      SleepOn(l, OnWrite, l.unit);
      return;
    end;

    -- sleep behind the holder of the hit way
    hit := Hits(v, t.addr);
    if hit then
      w := WayOf(v, t.addr);
      if HeldBy(w, l.unit) then
        SleepOn(l, OnUnit, Holder(w, l.unit));
        return;
      end;
      e := v.tags[w];
    end;

    -- choose a victim, invalid ways first
    if !hit & (t.op = ReadShared | t.op = ReadUnique) then
      invalid := exists k: Way do
                   !v.deleted[k] & !HeldBy(k, l.unit) & !v.tags[k].valid
                 end;
      found := false;
      for k: Way do
        if !v.deleted[k] & !HeldBy(k, l.unit)
         & v.tags[k].valid != invalid
         & (!found | k = choice) then
          w := k;
          found := true;
        end;
      end;
      if found then
        needEntry := v.tags[w].valid
                   & (v.tags[w].dirty | v.tags[w].mode = DirOwner);
      else
        needEntry := t.op = ReadUnique;
      end;
      if needEntry & !evictionFree then
        SleepOn(l, OnEntry, l.unit);
        return;
      end;
    end;

    CheckOrder(l.unit);
    t.fresh := false;

    switch t.op
    case WriteBack:
      -- hold the way before the pull, so the line cannot become a victim
      -- after the core has given its data away
      if hit then
        t.holds := true;
        t.way := w;
      end;
      l.action.pull := true;
      t.pass := Write;
      t.needPass := true;

    case Evict:
      if hit then
        if e.mode = DirOwner & e.owner = t.core then
          -- only the recorded owner may write the line
          e.mode := DirNone;
          undefine e.owner;
          if t.op = WriteBack then
            e.dirty := true;
            l.action.writeWay := true;
            l.action.way := w;
            l.action.writeData := t.pullData;
          end;
          WriteTag(l, w, e);
        elsif e.mode = DirPool & v.pool.sharers[t.core] then
          p := v.pool;
          p.sharers[t.core] := false;
          if !exists c: Core do p.sharers[c] end then
            p := EmptyPool();
            e.mode := DirNone;
            WriteTag(l, w, e);
          end;
          WritePool(l, p);
        end;
      end;
      l.action.respond := true;
      l.action.response := Comp;
      l.action.retire := true;

    case ReadShared:
      if hit then
        t.holds := true;
        t.way := w;
        switch e.mode
        case DirNone:
          e.mode := DirOwner;
          e.owner := t.core;
          WriteTag(l, w, e);
          Answer(l, DataExclusive, w);
        case DirOwner:
          if e.owner = t.core then
            error "owner reads its own line";
          end;
          t.acks[e.owner] := true;
          l.action.targets[e.owner] := true;
          l.action.snoop := true;
          l.action.snoopOp := Share;
          l.action.snoopAddr := t.addr;
          t.pass := Complete;
          t.needPass := true;
        case DirPool:
          p := v.pool;
          p.sharers[t.core] := true;
          WritePool(l, p);
          Answer(l, DataShared, w);
        case DirCluster:
          Answer(l, DataShared, w);
        end;
        if !t.needPass then
          t.credit := false;
        end;
      end;

    case ReadUnique:
      if hit then
        t.holds := true;
        t.way := w;
        SnoopAll(l, e, v.pool, true, t.core, Invalidate, t.addr);
        if AnyOwed(t.acks) then
          t.pass := Complete;
          t.needPass := true;
        else
          if e.mode = DirPool then
            WritePool(l, EmptyPool());
          end;
          e.mode := DirOwner;
          e.owner := t.core;
          WriteTag(l, w, e);
          Answer(l, DataUnique, w);
        end;
      end;
    end;

    -- miss
    if !hit & (t.op = ReadShared | t.op = ReadUnique) then
      t.credit := false;
      l.action.axiRead := true;
      t.memWait := true;
      t.axiSent := false;
      if needEntry then
        n := PickEntry(false);
        entries[n].state := EntryReserved;
        entries[n].addr := (found ? v.tags[w].addr : t.addr);
        t.reserved := true;
        t.entry := n;
      end;
      if found then
        if DeletedNow(w) then
          error "allocation picked a deleted way";
        end;
        t.holds := true;
        t.way := w;
        if v.tags[w].valid then
          t.victim := true;
          t.victimAddr := v.tags[w].addr;
          SnoopAll(l, v.tags[w], v.pool, false, t.core, Invalidate,
                   v.tags[w].addr);
          if needEntry then
            l.action.victimToEntry := true;
            l.action.way := w;
            l.action.entry := t.entry;
          end;
        end;
        t.pass := Fill;
        t.needPass := true;
      else
        t.noalloc := true;
      end;
    end;
  end;
end;

procedure DecideWrite(var l: StageLatch; v: View);
var w: Way; e: TagEntry; p: PoolEntry;
begin
  alias t: units[l.unit] do
    if Hits(v, t.addr) then
      w := WayOf(v, t.addr);
      e := v.tags[w];
      if e.mode = DirOwner & e.owner = t.core then
        -- only the recorded owner may write the line
        e.mode := DirNone;
        undefine e.owner;
        e.dirty := true;
        l.action.writeWay := true;
        l.action.way := w;
        l.action.writeData := t.pullData;
        WriteTag(l, w, e);
      elsif e.mode = DirPool & v.pool.sharers[t.core] then
        p := v.pool;
        p.sharers[t.core] := false;
        if !exists c: Core do p.sharers[c] end then
          p := EmptyPool();
          e.mode := DirNone;
          WriteTag(l, w, e);
        end;
        WritePool(l, p);
      end;
    end;
    l.action.respond := true;
    l.action.response := Comp;
    l.action.retire := true;
  end;
end;

procedure DecideComplete(var l: StageLatch; v: View);
var e: TagEntry; p: PoolEntry; o: Core; w: Way;
begin
  alias t: units[l.unit] do
    w := t.way;
    e := v.tags[w];
    if t.ackDirty then
      e.dirty := true;
      l.action.writeWay := true;
      l.action.way := w;
      l.action.writeData := t.ackData;
    end;
    if t.op = ReadShared then
      o := e.owner;
      undefine e.owner;
      if t.credit then
        if !poolFree then
          error "pool credit found no free entry";
        end;
        p := EmptyPool();
        p.busy := true;
        p.sharers[o] := true;
        p.sharers[t.core] := true;
        WritePool(l, p);
        e.mode := DirPool;
        t.credit := false;
      else
        e.mode := DirCluster;
      end;
      WriteTag(l, w, e);
      if t.ackDirty then
        AnswerWith(l, DataShared, t.ackData);
      else
        Answer(l, DataShared, w);
      end;
    else
      if e.mode = DirPool then
        WritePool(l, EmptyPool());
      end;
      e.mode := DirOwner;
      e.owner := t.core;
      WriteTag(l, w, e);
      if t.ackDirty then
        AnswerWith(l, DataUnique, t.ackData);
      else
        Answer(l, DataUnique, w);
      end;
    end;
    t.ackDirty := false;
    undefine t.ackData;
  end;
end;

-- Fill or free the writeback entry of a victim or a deleted line
procedure CloseEntry(var l: StageLatch; e: TagEntry; v: View);
var dirty: boolean;
begin
  alias t: units[l.unit] do
    dirty := e.dirty | t.ackDirty;
    if e.mode = DirPool then
      WritePool(l, EmptyPool());
    end;
    if t.reserved then
      l.action.entry := t.entry;
      if dirty then
        l.action.entryFull := true;
        if t.ackDirty then
          l.action.entryData := t.ackData;
        else
          l.action.entryData := entries[t.entry].data;
        end;
      else
        l.action.entryFree := true;
      end;
      t.reserved := false;
    elsif dirty then
      error "dirty line closed without a writeback entry";
    end;
    t.ackDirty := false;
    undefine t.ackData;
  end;
end;

procedure DecideFill(var l: StageLatch; v: View);
var e: TagEntry; w: Way;
begin
  alias t: units[l.unit] do
    w := t.way;
    if t.victim then
      CloseEntry(l, v.tags[w], v);
    end;
    undefine e;
    e.valid := true;
    e.addr := t.addr;
    e.dirty := false;
    e.mode := DirOwner;
    e.owner := t.core;
    WriteTag(l, w, e);
    l.action.writeWay := true;
    l.action.way := w;
    l.action.writeData := t.buffer;
    if t.op = ReadShared then
      AnswerWith(l, DataExclusive, t.buffer);
    else
      AnswerWith(l, DataUnique, t.buffer);
    end;
    undefine t.buffer;
  end;
end;

procedure DecideDelete(var l: StageLatch; v: View);
var row: WayRow; e: TagEntry; n: Entry;
begin
  alias t: units[l.unit] do
    switch l.pass
    case DeleteMark:
      row := v.deleted;
      row[DeletedWay] := true;
      l.write.deletedWrite := true;
      l.write.deleted := row;
      t.pass := DeleteTake;
      t.needPass := true;
    case DeleteTake:
      if HeldBy(DeletedWay, l.unit) then
        SleepOn(l, OnUnit, Holder(DeletedWay, l.unit));
        return;
      end;
      for k: Unit do
        if InUse(v, DeletedWay, l.unit) & units[k].active & units[k].op != Delete
         & units[k].addr = v.tags[DeletedWay].addr then
          SleepOn(l, OnUnit, k);
          return;
        end;
      end;
      e := v.tags[DeletedWay];
      if e.valid then
        t.holds := true;
        t.way := DeletedWay;
        t.addr := e.addr;
        SnoopAll(l, e, v.pool, false, 0, Invalidate, e.addr);
        if e.dirty | e.mode = DirOwner then
          n := PickEntry(true);
          entries[n].state := EntryReserved;
          entries[n].addr := e.addr;
          t.reserved := true;
          t.entry := n;
          l.action.victimToEntry := true;
          l.action.way := DeletedWay;
          l.action.entry := n;
        end;
        t.pass := DeleteFlush;
        t.needPass := true;
      else
        l.action.retire := true;
      end;
    case DeleteFlush:
      CloseEntry(l, v.tags[DeletedWay], v);
      undefine e;
      e.valid := false;
      WriteTag(l, DeletedWay, e);
      l.action.retire := true;
    end;
  end;
end;

-- S4 and S5

procedure DoS4(var l: StageLatch);
begin
  if l.write.tagWrite then
    tags[l.write.tagWay] := l.write.tag;
  end;
  if l.write.deletedWrite then
    deleted := l.write.deleted;
  end;
  if l.write.poolWrite then
    pool := l.write.pool;
  end;
  alias x: l.action do
    if x.readWay then
      x.data := data[x.way];
    end;
    if x.victimToEntry then
      entries[x.entry].data := data[x.way];
    end;
    if x.writeWay then
      data[x.way] := x.writeData;
    end;
    if x.axiRead then
      units[l.unit].axiSent := true;
    end;
    if x.entryFull then
      entries[x.entry].state := EntryFull;
      entries[x.entry].data := x.entryData;
    end;
    if x.entryFree then
      WakeWriteSleepers(entries[x.entry].addr);
      entries[x.entry].state := EntryFree;
      undefine entries[x.entry].addr;
      undefine entries[x.entry].data;
      WakeEntrySleeper();
    end;
  end;
end;

procedure DoS5(var l: StageLatch);
begin
  alias x: l.action do
    if x.respond then
      Respond(l.unit, x.response, x.data);
    end;
    if x.snoop then
      for c: Core do
        if x.targets[c] then
          if x.snoopOp = Share then
            SendToCore(c, SnpShared, x.snoopAddr, l.unit, false, false, false);
          else
            SendToCore(c, SnpInvalidate, x.snoopAddr, l.unit, false, false,
                       false);
          end;
        end;
      end;
    end;
    if x.pull then
      SendToCore(units[l.unit].core, Pull, units[l.unit].addr, l.unit, false,
                 false, false);
    end;
    if x.retire then
      Retire(l.unit);
    end;
  end;
end;

function Bypassed(l: StageLatch): View;
var v: View;
begin
  v := l.view;
  if BypassDepth >= 4 then
    Merge(v, history[1]);
  end;
  if BypassDepth >= 3 then
    Merge(v, history[0]);
  end;
  if BypassDepth >= 2 & pipe[5].valid then
    Merge(v, pipe[5].write);
  end;
  if BypassDepth >= 1 & pipe[4].valid then
    Merge(v, pipe[4].write);
  end;
  return v;
end;

-- Acks and write data always sink, so the core's reply reaches the slice at once
procedure SendFromCore(c: Core; op: FromCoreOp; a: Address; u: Unit;
                       hasData: boolean; d: Value);
begin
  alias t: units[u] do
    switch op
    case SnpAck, SnpAckData:
      if !t.active | !t.acks[c] then
        error "unexpected snoop ack";
      end;
      t.acks[c] := false;
      -- dirty data counts only from the recorded owner
      if op = SnpAckData & OwnedBy(t.way, c) then
        t.ackDirty := true;
        t.ackData := d;
      end;
    case CompAck:
      if !t.active | !t.compAck | t.core != c
       | (t.noalloc & t.op = ReadUnique) then
        error "unexpected CompAck";
      end;
      Retire(u);
    case CompAckData:
      if !t.active | !t.compAck | t.core != c
       | !(t.noalloc & t.op = ReadUnique) then
        error "unexpected CompAckData";
      end;
      entries[t.entry].state := EntryFull;
      entries[t.entry].data := d;
      t.reserved := false;
      Retire(u);
    case WriteData:
      if !t.active | t.op != WriteBack | t.pass != Write | t.core != c
       | t.pulled then
        error "unexpected write data";
      end;
      t.pulled := true;
      t.pullData := d;
    end;
  end;
end;

function Drained(): boolean;
begin
  return (forall u: Unit do !units[u].active end)
       & (forall s: Stage do !pipe[s].valid end)
       & (forall e: Entry do entries[e].state = EntryFree end)
       & (forall p: Pending do !pending[p].valid end)
       & (forall c: Core do
            toCore[c].count = 0
            & forall a: Address do cores[c][a].pending = Quiet end
          end);
end;

startstate
begin
  for c: Core do
    for a: Address do
      undefine cores[c][a];
      cores[c][a].state := I;
      cores[c][a].pending := Quiet;
    end;
    undefine toCore[c];
    toCore[c].count := 0;
  end;
  for w: Way do
    undefine tags[w];
    tags[w].valid := false;
    undefine data[w];
    deleted[w] := false;
  end;
  pool := EmptyPool();
  poolFree := true;
  for u: Unit do
    undefine units[u];
    units[u].active := false;
  end;
  for e: Entry do
    undefine entries[e];
    entries[e].state := EntryFree;
    entries[e].deletion := e = EntryCount - 1;
  end;
  for p: Pending do
    undefine pending[p];
    pending[p].valid := false;
  end;
  for a: Address do
    memory[a] := true;
  end;
  for s: Stage do
    ClearLatch(pipe[s]);
  end;
  ClearWrite(history[0]);
  ClearWrite(history[1]);
  preferIngress := true;
  deletionIssued := false;
  issued := 0;
  idle := false;
end;

-- Pipeline clock

ruleset choice: Way do
  rule "clock"
    true
  ==>
  var
    issue: StageLatch;
    decided: StageLatch;
    v: View;
    ingress: boolean;
    others: boolean;
    useIngress: boolean;
    found: boolean;
    pick: Unit;
    evictionFree: boolean;
    u: Unit;
  begin
    -- S0 picks from the state at the start of the cycle
    ClearLatch(issue);
    ingress := exists k: Unit do PassReady(k) & units[k].fresh end;
    others := exists k: Unit do PassReady(k) & !units[k].fresh end;
    if ingress | others then
      useIngress := ingress & (!others | preferIngress);
      if ingress & others then
        preferIngress := !useIngress;
      end;
      found := false;
      for k: Unit do
        if PassReady(k) & units[k].fresh = useIngress
         & (!found | units[k].age < units[pick].age) then
          pick := k;
          found := true;
        end;
      end;
      issue.valid := true;
      issue.unit := pick;
      issue.pass := units[pick].pass;
      issue.view := CurrentView();
      issue.writeMatch := false;
      for k: Unit do
        issue.victimMatch[k] := false;
      end;
    end;

    -- S1 compares the line with trackers, victims and memory writes
    if pipe[1].valid & units[pipe[1].unit].op != Delete then
      u := pipe[1].unit;
      for k: Unit do
        pipe[1].victimMatch[k] := k != u & units[k].active & units[k].victim
                                & units[k].victimAddr = units[u].addr;
        if k != u & units[k].active & units[k].op != Delete
         & units[k].addr = units[u].addr & !units[k].ahead[u] then
          error "a pass found an older tracker on its line";
        end;
      end;
      pipe[1].writeMatch := WriteInFlight(units[u].addr);
    end;

    -- S3 sees its S1 read through the bypass
    if pipe[3].valid then
      v := Bypassed(pipe[3]);
    end;
    evictionFree := FreeEntry(false);

    -- S5 responds, snoops and retires
    if pipe[5].valid then
      DoS5(pipe[5]);
    end;

    -- S3 decides and commits
    ClearLatch(decided);
    if pipe[3].valid then
      decided := pipe[3];
      ClearWrite(decided.write);
      ClearAction(decided.action);
      units[decided.unit].inPass := false;
      if units[decided.unit].op = Delete then
        DecideDelete(decided, v);
      else
        switch decided.pass
        case Lookup:
          DecideLookup(decided, v, choice, evictionFree);
        case Write:
          DecideWrite(decided, v);
        case Complete:
          DecideComplete(decided, v);
        case Fill:
          DecideFill(decided, v);
        end;
      end;
      undefine decided.view;
      undefine decided.victimMatch;
      undefine decided.writeMatch;
    end;

    -- S4 writes the arrays
    if pipe[4].valid then
      DoS4(pipe[4]);
    end;

    -- Shift
    if pipe[5].valid then
      history[1] := history[0];
      history[0] := pipe[5].write;
    else
      history[1] := history[0];
      ClearWrite(history[0]);
    end;
    pipe[5] := pipe[4];
    pipe[4] := decided;
    pipe[3] := pipe[2];
    pipe[2] := pipe[1];
    pipe[1] := issue;
    if issue.valid then
      units[issue.unit].inPass := true;
      units[issue.unit].needPass := false;
    end;
  end;
end;

-- A spent budget ends a run, so an idle slice toggles a flag to tell that end
-- from a deadlock
rule "slice idles after the last request"
  issued = RequestBudget & deletionIssued & Drained()
==>
begin
  idle := !idle;
end;

-- Admission

procedure Admit(c: Core; n: Tracker; op: RequestOp; a: Address);
begin
  issued := issued + 1;
  alias t: units[n] do
    t.credit := op = ReadShared & poolFree
              & !exists k: Unit do units[k].active & units[k].credit end;
    t.linked := false;
    for k: Unit do
      if units[k].active & units[k].op != Delete & units[k].addr = a
       & IsTail(k) then
        t.linked := true;
        t.pred := k;
      end;
      t.ahead[k] := units[k].active & units[k].op != Delete
                  & units[k].addr = a;
    end;
    t.age := ActiveCount();
    t.active := true;
    t.op := op;
    t.core := c;
    t.addr := a;
    t.pass := Lookup;
    t.needPass := true;
    t.inPass := false;
    t.sleep := Awake;
    t.fresh := true;
    t.holds := false;
    t.victim := false;
    t.noalloc := false;
    t.reserved := false;
    t.ackDirty := false;
    t.memWait := false;
    t.compAck := false;
    for k: Core do
      t.acks[k] := false;
    end;
    if op = WriteBack then
      t.pulled := false;
    end;
  end;
end;

rule "deletion command"
  !deletionIssued
==>
begin
  alias t: units[TrackerCount] do
    t.age := ActiveCount();
    t.active := true;
    t.op := Delete;
    t.credit := false;
    t.pass := DeleteMark;
    t.needPass := true;
    t.inPass := false;
    t.sleep := Awake;
    t.fresh := false;
    t.linked := false;
    t.holds := false;
    t.victim := false;
    t.reserved := false;
    t.ackDirty := false;
    t.memWait := false;
    t.compAck := false;
    for k: Core do
      t.acks[k] := false;
    end;
    for k: Unit do
      t.ahead[k] := false;
    end;
  end;
  deletionIssued := true;
end;

-- Memory

ruleset u: Unit do
  rule "memory returns read data"
    units[u].active & units[u].memWait & units[u].axiSent
  ==>
  begin
    alias t: units[u] do
      t.buffer := memory[t.addr];
      t.memWait := false;
      t.axiSent := false;
      if t.noalloc then
        -- a no-allocate line goes out of the line buffer without a pass
        if t.op = ReadShared then
          SendToCore(t.core, DataShared, t.addr, u, true, t.buffer, true);
        else
          SendToCore(t.core, DataUnique, t.addr, u, true, t.buffer, true);
        end;
        undefine t.buffer;
        t.compAck := true;
      end;
    end;
  end;
end;

ruleset e: Entry; p: Pending do
  rule "memory takes write data"
    entries[e].state = EntryFull & !pending[p].valid
  ==>
  begin
    pending[p].valid := true;
    pending[p].addr := entries[e].addr;
    pending[p].data := entries[e].data;
    entries[e].state := EntryFree;
    undefine entries[e].addr;
    undefine entries[e].data;
    WakeEntrySleeper();
  end;
end;

ruleset p: Pending do
  rule "memory answers write"
    pending[p].valid
  ==>
  var a: Address;
  begin
    a := pending[p].addr;
    memory[a] := pending[p].data;
    undefine pending[p];
    pending[p].valid := false;
    WakeWriteSleepers(a);
  end;
end;

-- Cores

ruleset c: Core; a: Address; n: Tracker do

  rule "core sends ReadShared"
    cores[c][a].state = I & CanIssue(c) & !units[n].active
  ==>
  begin
    cores[c][a].pending := WaitShared;
    Admit(c, n, ReadShared, a);
  end;

  rule "core sends ReadUnique"
    cores[c][a].state = I & CanIssue(c) & !units[n].active
  ==>
  begin
    cores[c][a].pending := WaitUnique;
    Admit(c, n, ReadUnique, a);
  end;

  rule "core sends WriteBack"
    cores[c][a].state = M & CanIssue(c) & !units[n].active
  ==>
  begin
    cores[c][a].pending := WaitWriteBack;
    cores[c][a].pulled := false;
    Admit(c, n, WriteBack, a);
  end;

  rule "core sends Evict"
    (cores[c][a].state = S | cores[c][a].state = E) & CanIssue(c) & !units[n].active
  ==>
  begin
    cores[c][a].pending := WaitEvict;
    undefine cores[c][a].data;
    Admit(c, n, Evict, a);
  end;

  rule "core returns no-allocate line"
    cores[c][a].pending = HoldNoAllocate
  ==>
  begin
    alias line: cores[c][a] do
      SendFromCore(c, CompAckData, a, line.unit, true, line.data);
      undefine line;
      line.state := I;
      line.pending := Quiet;
    end;
  end;

end;

-- A core that takes an exclusive line either keeps it clean or writes it at once,
-- because nothing can observe the line between the two
ruleset c: Core; store: boolean do

  rule "core takes message"
    toCore[c].count > 0
  ==>
  var m: ToCore;
  begin
    m := toCore[c].entry[0];
    PopToCore(c);
    alias line: cores[c][m.addr] do
      switch m.op
      case DataShared:
        if line.pending != WaitShared then
          error "DataShared reached a core that did not ask for it";
        end;
        if !m.data then
          error "DataShared carried stale data";
        end;
        if m.noalloc then
          undefine line.data;
          line.state := I;
        else
          line.data := m.data;
          line.state := S;
        end;
        line.pending := Quiet;
        SendFromCore(c, CompAck, m.addr, m.unit, false, false);
      case DataExclusive:
        if line.pending != WaitShared | m.noalloc then
          error "unexpected DataExclusive";
        end;
        if !m.data then
          error "DataExclusive carried stale data";
        end;
        line.data := m.data;
        line.state := E;
        line.pending := Quiet;
        if store then
          line.state := M;
          MarkStale(m.addr);
          line.data := true;
        end;
        SendFromCore(c, CompAck, m.addr, m.unit, false, false);
      case DataUnique:
        if line.pending != WaitUnique then
          error "DataUnique reached a core that did not ask for it";
        end;
        if !m.data then
          error "DataUnique carried stale data";
        end;
        line.data := m.data;
        line.state := E;
        if store then
          line.state := M;
          MarkStale(m.addr);
          line.data := true;
        end;
        if m.noalloc then
          line.pending := HoldNoAllocate;
          line.unit := m.unit;
        else
          line.pending := Quiet;
          SendFromCore(c, CompAck, m.addr, m.unit, false, false);
        end;
      case Comp:
        switch line.pending
        case WaitWriteBack:
          if !line.pulled then
            error "WriteBack completed before its data was pulled";
          end;
        case WaitEvict:
        else
          error "unexpected completion";
        end;
        undefine line;
        line.state := I;
        line.pending := Quiet;
      case Pull:
        if line.pending != WaitWriteBack | line.pulled then
          error "unexpected pull";
        end;
        -- a core that has answered the pull no longer holds the line
        SendFromCore(c, WriteData, m.addr, m.unit, true, line.data);
        line.pulled := true;
        line.state := I;
        undefine line.data;
      case SnpShared:
        if line.pending = HoldNoAllocate
         | !((line.state = E | line.state = M)
             & (line.pending = Quiet | line.pending = WaitWriteBack
                | line.pending = WaitEvict)) then
          error "SnpShared reached a core that is not the owner";
        end;
        if line.state = M then
          SendFromCore(c, SnpAckData, m.addr, m.unit, true, line.data);
        else
          SendFromCore(c, SnpAck, m.addr, m.unit, false, false);
        end;
        line.state := S;
      case SnpInvalidate:
        if line.pending = HoldNoAllocate then
          error "snoop reached a core holding a no-allocate line";
        end;
        if line.state = M then
          SendFromCore(c, SnpAckData, m.addr, m.unit, true, line.data);
        else
          SendFromCore(c, SnpAck, m.addr, m.unit, false, false);
        end;
        line.state := I;
        if line.pending != WaitWriteBack then
          undefine line.data;
        end;
      end;
    end;
  end;


end;

-- Safety properties

invariant "at most one writer and no reader beside it"
  forall a: Address do
    forall c: Core do
      forall k: Core do
        (c != k & Writable(c, a)) -> !Readable(k, a)
      end
    end
  end;

invariant "an owner pointer means no other holder"
  forall w: Way do
    (tags[w].valid & tags[w].mode = DirOwner)
    -> forall c: Core do
         c = tags[w].owner | !Readable(c, tags[w].addr)
       end
  end;

invariant "the directory covers every holder"
  forall c: Core do
    forall a: Address do
      (Readable(c, a) & cores[c][a].pending != HoldNoAllocate)
      -> exists w: Way do
           tags[w].valid & tags[w].addr = a & Covers(tags[w], pool, c)
         end
    end
  end;

invariant "every private copy holds the latest data"
  forall c: Core do
    forall a: Address do
      Readable(c, a) -> cores[c][a].data
    end
  end;

invariant "a line without holders holds the latest data"
  forall w: Way do
    (tags[w].valid & tags[w].mode = DirNone) -> data[w]
  end;

invariant "memory holds the latest data of an absent line"
  forall a: Address do
    (!exists w: Way do tags[w].valid & tags[w].addr = a end
     & !exists c: Core do cores[c][a].pending = HoldNoAllocate end
     & !exists k: Unit do
          units[k].active & units[k].op = ReadUnique & units[k].noalloc
          & units[k].addr = a
        end)
    -> ReadMemory(a)
  end;

invariant "a deleted way is never allocated"
  (deletionIssued & !units[TrackerCount].active)
  -> (!tags[DeletedWay].valid & !HeldBy(DeletedWay, TrackerCount));

-- Scenarios the run must reach

cover "a lookup merges the oldest bypassed write"
  pipe[3].valid & pipe[3].pass = Lookup & history[1].tagWrite;

cover "a lookup merges the deletion bit from S4"
  pipe[3].valid & pipe[3].pass = Lookup & pipe[4].valid
  & pipe[4].write.deletedWrite;

cover "an operation sleeps behind a victim"
  exists u: Unit do
    units[u].active & units[u].sleep = OnUnit & units[u].op != Delete
    & units[units[u].sleepUnit].active & units[units[u].sleepUnit].victim
  end;

cover "an operation sleeps behind a memory write"
  exists u: Unit do units[u].active & units[u].sleep = OnWrite end;

cover "a request waits behind another on its line"
  exists u: Unit do units[u].active & units[u].linked end;

cover "deletion waits for a holder"
  units[TrackerCount].active & units[TrackerCount].sleep = OnUnit;

cover "deletion flushes a dirty line"
  exists e: Entry do entries[e].deletion & entries[e].state = EntryFull end;

cover "no-allocate line held by a core"
  exists c: Core do
    exists a: Address do cores[c][a].pending = HoldNoAllocate end
  end;

cover "line shared through the pool"
  exists w: Way do tags[w].valid & tags[w].mode = DirPool end;

cover "line falls back to the cluster vector"
  exists w: Way do tags[w].valid & tags[w].mode = DirCluster end;

cover "a victim match waits only for a CompAck between S1 and S3"
  exists s: Stage do
    s <= 3 & pipe[s].valid & units[pipe[s].unit].op != Delete
    & exists k: Unit do
        pipe[s].victimMatch[k] & units[k].active & units[k].compAck
      end
  end;
