-- Slice directory message model

const
  CoreCount: 3;
  AddressCount: 2;
  WayCount: 2;
  TrackerCount: 2;
  Outstanding: 1;
  InFlight: 2;
  DeletedWay: 1;
  Deletion: true;
  PoolErrors: false;
  PoolQuota: 1;
  RequestDepth: 1;
  ResponseDepth: 1;
  SnoopDepth: 3;
  AckDepth: 4;
  RequestBudget: 5;

type
  Core: 0..CoreCount-1;
  Cluster: 0..1;
  Address: scalarset(AddressCount);
  Way: 0..WayCount-1;
  -- a data item is true while it holds the latest write of its line
  Value: boolean;
  Tracker: scalarset(TrackerCount);

  -- a snoop comes from a request tracker or from the maintenance tracker
  SnoopId: record
    deletion: boolean;
    tracker: Tracker;
  end;

  CoreVector: array[Core] of boolean;
  ClusterVector: array[Cluster] of boolean;

  RequestOp: enum {ReadShared, ReadUnique, CleanUnique, WriteBack, Evict};
  ResponseOp: enum {DataShared, DataExclusive, DataUnique, Comp, Pull};
  SnoopOp: enum {SnpShared, SnpInvalidate};
  AckOp: enum {SnpAck, SnpAckData, CompAck, CompAckData, WriteData};

  Request: record
    op: RequestOp;
    addr: Address;
  end;

  Response: record
    op: ResponseOp;
    addr: Address;
    tracker: Tracker;
    data: Value;
    noalloc: boolean;
  end;

  Snoop: record
    op: SnoopOp;
    addr: Address;
    id: SnoopId;
  end;

  Ack: record
    op: AckOp;
    addr: Address;
    id: SnoopId;
    data: Value;
  end;

  RequestQueue: record
    count: 0..RequestDepth;
    entry: array[0..RequestDepth-1] of Request;
  end;

  ResponseQueue: record
    count: 0..ResponseDepth;
    entry: array[0..ResponseDepth-1] of Response;
  end;

  SnoopQueue: record
    count: 0..SnoopDepth;
    entry: array[0..SnoopDepth-1] of Snoop;
  end;

  AckQueue: record
    count: 0..AckDepth;
    entry: array[0..AckDepth-1] of Ack;
  end;

  -- Private cache line
  LineState: enum {I, S, E, M};
  Pending: enum {Quiet, WaitShared, WaitUnique, WaitUpgrade, WaitWriteBack,
                 WaitEvict, HoldNoAllocate};

  CoreLine: record
    state: LineState;
    pending: Pending;
    data: Value;
    pulled: boolean;
    tracker: Tracker;
  end;

  -- Slice arrays
  DirMode: enum {DirNone, DirOwner, DirPool, DirCluster};

  TagEntry: record
    valid: boolean;
    addr: Address;
    data: Value;
    dirty: boolean;
    mode: DirMode;
    owner: Core;
    clusters: ClusterVector;
  end;

  PoolEntry: record
    busy: boolean;
    bad: boolean;
    sharers: CoreVector;
  end;

  TrackerState: enum {TrackerIdle, TrackerWait, TrackerPull, TrackerSnoop,
                      TrackerEvict, TrackerCompAck};

  TrackerEntry: record
    state: TrackerState;
    op: RequestOp;
    core: Core;
    addr: Address;
    linked: boolean;
    pred: Tracker;
    pulled: boolean;
    pullData: Value;
    credit: boolean;
    holds: boolean;
    way: Way;
    noalloc: boolean;
    exact: boolean;
    acks: CoreVector;
    ackDirty: boolean;
    ackData: Value;
    buffer: Value;
    victim: boolean;
    victimAddr: Address;
    reserved: boolean;
    -- trackers that were active on this line at admission
    ahead: array[Tracker] of boolean;
  end;

  DeleteState: enum {DeleteIdle, DeleteArmed, DeleteFlush, DeleteDone};

  DeleteEntry: record
    state: DeleteState;
    acks: CoreVector;
    ackDirty: boolean;
    ackData: Value;
    reserved: boolean;
  end;

var
  cores: array[Core] of array[Address] of CoreLine;

  requests: array[Core] of RequestQueue;
  responses: array[Core] of ResponseQueue;
  snoops: array[Core] of SnoopQueue;
  acks: array[Core] of AckQueue;

  tags: array[Way] of TagEntry;
  deleted: array[Way] of boolean;
  pool: PoolEntry;
  trackers: array[Tracker] of TrackerEntry;
  maintenance: DeleteEntry;
  evictionReserved: boolean;
  issued: 0..RequestBudget;
  idle: boolean;
  memory: array[Address] of Value;

-- Helpers over the topology

function ClusterOf(c: Core): Cluster;
begin
  return c / 2;
end;

function Readable(c: Core; a: Address): boolean;
begin
  return cores[c][a].state != I
       & (cores[c][a].pending = Quiet
          | cores[c][a].pending = WaitUpgrade
          | cores[c][a].pending = HoldNoAllocate);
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
var n: 0..AddressCount;
begin
  n := 0;
  for a: Address do
    if cores[c][a].pending != Quiet then
      n := n + 1;
    end;
  end;
  return n < Outstanding & requests[c].count < RequestDepth
       & Busy() < InFlight & issued < RequestBudget;
end;

function Writable(c: Core; a: Address): boolean;
begin
  return (cores[c][a].state = E | cores[c][a].state = M)
       & (cores[c][a].pending = Quiet | cores[c][a].pending = HoldNoAllocate);
end;

-- Channel helpers

procedure SendRequest(c: Core; op: RequestOp; a: Address);
begin
  issued := issued + 1;
  alias q: requests[c] do
    assert q.count < RequestDepth "request queue depth exceeded";
    q.entry[q.count].op := op;
    q.entry[q.count].addr := a;
    q.count := q.count + 1;
  end;
end;

procedure PopRequest(c: Core);
begin
  alias q: requests[c] do
    for i: 0..RequestDepth-1 do
      if i < RequestDepth - 1 then
        q.entry[i] := q.entry[i+1];
      end;
    end;
    undefine q.entry[RequestDepth-1];
    q.count := q.count - 1;
  end;
end;

procedure SendResponse(c: Core; op: ResponseOp; a: Address; t: Tracker;
                       hasData: boolean; d: Value; noalloc: boolean);
begin
  alias q: responses[c] do
    assert q.count < ResponseDepth "response queue depth exceeded";
    q.entry[q.count].op := op;
    q.entry[q.count].addr := a;
    q.entry[q.count].tracker := t;
    q.entry[q.count].noalloc := noalloc;
    if hasData then
      q.entry[q.count].data := d;
    end;
    q.count := q.count + 1;
  end;
end;

procedure PopResponse(c: Core);
begin
  alias q: responses[c] do
    for i: 0..ResponseDepth-1 do
      if i < ResponseDepth - 1 then
        q.entry[i] := q.entry[i+1];
      end;
    end;
    undefine q.entry[ResponseDepth-1];
    q.count := q.count - 1;
  end;
end;

procedure SendSnoop(c: Core; op: SnoopOp; a: Address; id: SnoopId);
begin
  alias q: snoops[c] do
    assert q.count < SnoopDepth "snoop queue depth exceeded";
    q.entry[q.count].op := op;
    q.entry[q.count].addr := a;
    q.entry[q.count].id := id;
    q.count := q.count + 1;
  end;
end;

procedure PopSnoop(c: Core);
begin
  alias q: snoops[c] do
    for i: 0..SnoopDepth-1 do
      if i < SnoopDepth - 1 then
        q.entry[i] := q.entry[i+1];
      end;
    end;
    undefine q.entry[SnoopDepth-1];
    q.count := q.count - 1;
  end;
end;

procedure SendAck(c: Core; op: AckOp; a: Address; id: SnoopId;
                  hasData: boolean; d: Value);
begin
  alias q: acks[c] do
    -- the slice reserves every ack slot before it sends, so a full queue is a model fault
    assert q.count < AckDepth "ack queue depth exceeded";
    q.entry[q.count].op := op;
    q.entry[q.count].addr := a;
    q.entry[q.count].id := id;
    if hasData then
      q.entry[q.count].data := d;
    end;
    q.count := q.count + 1;
  end;
end;

procedure PopAck(c: Core);
begin
  alias q: acks[c] do
    for i: 0..AckDepth-1 do
      if i < AckDepth - 1 then
        q.entry[i] := q.entry[i+1];
      end;
    end;
    undefine q.entry[AckDepth-1];
    q.count := q.count - 1;
  end;
end;

-- Directory helpers

function Hits(a: Address): boolean;
begin
  return exists w: Way do tags[w].valid & tags[w].addr = a end;
end;

function WayOf(a: Address): Way;
begin
  for w: Way do
    if tags[w].valid & tags[w].addr = a then
      return w;
    end;
  end;
  error "WayOf called on a miss";
end;

function Covers(w: Way; c: Core): boolean;
begin
  switch tags[w].mode
  case DirNone:
    return false;
  case DirOwner:
    return tags[w].owner = c;
  case DirPool:
    return pool.bad | pool.sharers[c];
  case DirCluster:
    return tags[w].clusters[ClusterOf(c)];
  end;
end;

-- Snoop every core the entry may name, leaving out one requester
procedure SnoopHolders(w: Way; skip: boolean; requester: Core; op: SnoopOp;
                       id: SnoopId; var owed: CoreVector);
begin
  for c: Core do
    owed[c] := Covers(w, c) & !(skip & c = requester);
    if owed[c] then
      SendSnoop(c, op, tags[w].addr, id);
    end;
  end;
end;

-- Dirty ack data counts only from the recorded owner, because a core that kept
-- a written-back line until its completion would answer a cluster snoop with
-- an old copy
function OwnedBy(w: Way; c: Core): boolean;
begin
  return tags[w].mode = DirOwner & tags[w].owner = c;
end;

function AnyOwed(owed: CoreVector): boolean;
begin
  return exists c: Core do owed[c] end;
end;

procedure FreePool();
begin
  undefine pool;
  pool.busy := false;
end;

procedure ClearDirectory(w: Way);
begin
  undefine tags[w].owner;
  undefine tags[w].clusters;
  tags[w].mode := DirNone;
end;

-- Writeback buffer

function EvictionEntryFree(): boolean;
begin
  return !evictionReserved;
end;

-- A memory write takes effect when its writeback entry fills
procedure PushWriteback(a: Address; d: Value);
begin
  memory[a] := d;
end;

function ReadMemory(a: Address): Value;
begin
  return memory[a];
end;

-- Tracker helpers

function Active(t: Tracker): boolean;
begin
  return trackers[t].state != TrackerIdle;
end;

function RequestId(t: Tracker): SnoopId;
var id: SnoopId;
begin
  id.deletion := false;
  id.tracker := t;
  return id;
end;

function DeletionId(): SnoopId;
var id: SnoopId;
begin
  id.deletion := true;
  return id;
end;

function IsTail(t: Tracker): boolean;
begin
  return !exists u: Tracker do
            Active(u) & trackers[u].linked & trackers[u].pred = t
          end;
end;

function WayHeld(w: Way; t: Tracker): boolean;
begin
  return (exists u: Tracker do
            u != t & Active(u) & trackers[u].holds & trackers[u].way = w
          end)
       | (maintenance.state = DeleteFlush & w = DeletedWay);
end;

function Eligible(w: Way; t: Tracker): boolean;
begin
  return !deleted[w] & !WayHeld(w, t);
end;

-- Victim, held way and same-line checks made before a tracker's first pass
function Ready(t: Tracker): boolean;
begin
  alias tr: trackers[t] do
    return tr.state = TrackerWait
         & !tr.linked
         & !(exists u: Tracker do
               u != t & Active(u) & trackers[u].victim
               & trackers[u].victimAddr = tr.addr
             end)
         & !(Hits(tr.addr) & WayHeld(WayOf(tr.addr), t));
  end;
end;

function IsRead(op: RequestOp): boolean;
begin
  return op = ReadShared | op = ReadUnique | op = CleanUnique;
end;

function NeedsWriteback(w: Way): boolean;
begin
  return tags[w].valid & (tags[w].dirty | tags[w].mode = DirOwner);
end;

procedure CheckOrder(t: Tracker);
begin
  for u: Tracker do
    if trackers[t].ahead[u] & trackers[u].state = TrackerWait then
      error "a request took effect ahead of an older one on its line";
    end;
  end;
end;

procedure Retire(t: Tracker);
begin
  assert !trackers[t].reserved "tracker retired with a writeback reservation";
  for u: Tracker do
    if Active(u) & u != t then
      if trackers[u].linked & trackers[u].pred = t then
        trackers[u].linked := false;
        undefine trackers[u].pred;
      end;
      trackers[u].ahead[t] := false;
    end;
  end;
  undefine trackers[t];
  trackers[t].state := TrackerIdle;
end;

procedure Respond(t: Tracker; op: ResponseOp; hasData: boolean; d: Value);
begin
  alias tr: trackers[t] do
    SendResponse(tr.core, op, tr.addr, t, hasData, d, tr.noalloc);
  end;
end;

-- Make the requester the owner and answer a ReadUnique or CleanUnique
procedure Promote(t: Tracker; d: Value);
begin
  alias tr: trackers[t] do
  alias tag: tags[tr.way] do
    if tag.mode = DirPool then
      FreePool();
    end;
    ClearDirectory(tr.way);
    tag.mode := DirOwner;
    tag.owner := tr.core;
    if tr.op = CleanUnique & tr.exact then
      Respond(t, Comp, false, d);
    else
      Respond(t, DataUnique, true, d);
    end;
    tr.state := TrackerCompAck;
    undefine tr.exact;
  end;
  end;
end;

-- Mark every copy of a line stale after a store
procedure Stale(var d: Value);
begin
  if !isundefined(d) then
    d := false;
  end;
end;

procedure MarkStale(a: Address);
begin
  memory[a] := false;
  for c: Core do
    Stale(cores[c][a].data);
    for i: 0..ResponseDepth-1 do
      if i < responses[c].count & responses[c].entry[i].addr = a then
        Stale(responses[c].entry[i].data);
      end;
    end;
    for i: 0..AckDepth-1 do
      if i < acks[c].count & acks[c].entry[i].addr = a then
        Stale(acks[c].entry[i].data);
      end;
    end;
  end;
  for w: Way do
    if tags[w].valid & tags[w].addr = a then
      tags[w].data := false;
    end;
  end;
  for t: Tracker do
    if Active(t) & trackers[t].addr = a then
      Stale(trackers[t].pullData);
      Stale(trackers[t].buffer);
    end;
    if Active(t) & (trackers[t].victim & trackers[t].victimAddr = a
                    | !trackers[t].victim & trackers[t].addr = a) then
      Stale(trackers[t].ackData);
    end;
  end;
  if maintenance.state = DeleteFlush & tags[DeletedWay].addr = a then
    Stale(maintenance.ackData);
  end;
end;

function Drained(): boolean;
begin
  return (forall t: Tracker do !Active(t) end)
       & maintenance.state != DeleteArmed & maintenance.state != DeleteFlush
       & forall c: Core do
           requests[c].count = 0 & responses[c].count = 0
           & snoops[c].count = 0 & acks[c].count = 0
           & forall a: Address do cores[c][a].pending = Quiet end
         end;
end;

startstate
begin
  for c: Core do
    for a: Address do
      undefine cores[c][a];
      cores[c][a].state := I;
      cores[c][a].pending := Quiet;
    end;
    undefine requests[c];
    requests[c].count := 0;
    undefine responses[c];
    responses[c].count := 0;
    undefine snoops[c];
    snoops[c].count := 0;
    undefine acks[c];
    acks[c].count := 0;
  end;
  for a: Address do
    memory[a] := true;
  end;
  for w: Way do
    undefine tags[w];
    tags[w].valid := false;
    deleted[w] := false;
  end;
  FreePool();
  for t: Tracker do
    undefine trackers[t];
    trackers[t].state := TrackerIdle;
  end;
  undefine maintenance;
  maintenance.state := DeleteIdle;
  issued := 0;
  idle := false;
  evictionReserved := false;
end;

-- Cores

ruleset c: Core; a: Address do

  rule "core sends ReadShared"
    cores[c][a].state = I & cores[c][a].pending = Quiet
    & CanIssue(c)
  ==>
  begin
    SendRequest(c, ReadShared, a);
    cores[c][a].pending := WaitShared;
  end;

  rule "core sends ReadUnique"
    cores[c][a].state = I & cores[c][a].pending = Quiet
    & CanIssue(c)
  ==>
  begin
    SendRequest(c, ReadUnique, a);
    cores[c][a].pending := WaitUnique;
  end;

  rule "core sends CleanUnique"
    cores[c][a].state = S & cores[c][a].pending = Quiet
    & CanIssue(c)
  ==>
  begin
    SendRequest(c, CleanUnique, a);
    cores[c][a].pending := WaitUpgrade;
  end;

  rule "core sends WriteBack"
    cores[c][a].state = M & cores[c][a].pending = Quiet
    & CanIssue(c)
  ==>
  begin
    SendRequest(c, WriteBack, a);
    cores[c][a].pending := WaitWriteBack;
    cores[c][a].pulled := false;
  end;

  rule "core sends Evict"
    (cores[c][a].state = S | cores[c][a].state = E)
    & cores[c][a].pending = Quiet
    & CanIssue(c)
  ==>
  begin
    SendRequest(c, Evict, a);
    cores[c][a].pending := WaitEvict;
    undefine cores[c][a].data;
  end;

  rule "core stores"
    Writable(c, a)
  ==>
  begin
    cores[c][a].state := M;
    MarkStale(a);
    cores[c][a].data := true;
  end;

  rule "core returns no-allocate line"
    cores[c][a].pending = HoldNoAllocate
  ==>
  begin
    alias line: cores[c][a] do
      SendAck(c, CompAckData, a, RequestId(line.tracker), true, line.data);
      undefine line;
      line.state := I;
      line.pending := Quiet;
    end;
  end;

end;

ruleset c: Core do

  rule "core takes response"
    responses[c].count > 0
  ==>
  var m: Response;
  begin
    m := responses[c].entry[0];
    PopResponse(c);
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
        SendAck(c, CompAck, m.addr, RequestId(m.tracker), false, false);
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
        SendAck(c, CompAck, m.addr, RequestId(m.tracker), false, false);
      case DataUnique:
        if line.pending != WaitUnique & line.pending != WaitUpgrade then
          error "DataUnique reached a core that did not ask for it";
        end;
        if !m.data then
          error "DataUnique carried stale data";
        end;
        line.data := m.data;
        line.state := E;
        if m.noalloc then
          line.pending := HoldNoAllocate;
          line.tracker := m.tracker;
        else
          line.pending := Quiet;
          SendAck(c, CompAck, m.addr, RequestId(m.tracker), false, false);
        end;
      case Comp:
        switch line.pending
        case WaitUpgrade:
          if line.state != S then
            error "upgrade completion reached a core that lost its copy";
          end;
          line.state := E;
          line.pending := Quiet;
          SendAck(c, CompAck, m.addr, RequestId(m.tracker), false, false);
        case WaitWriteBack:
          if !line.pulled then
            error "WriteBack completed before its data was pulled";
          end;
          undefine line;
          line.state := I;
          line.pending := Quiet;
        case WaitEvict:
          undefine line;
          line.state := I;
          line.pending := Quiet;
        else
          error "unexpected completion";
        end;
      case Pull:
        if line.pending != WaitWriteBack | line.pulled then
          error "unexpected pull";
        end;
        -- a core that has answered the pull no longer holds the line
        SendAck(c, WriteData, m.addr, RequestId(m.tracker), true, line.data);
        line.pulled := true;
        line.state := I;
        undefine line.data;
      end;
    end;
  end;

  rule "core takes snoop"
    snoops[c].count > 0
  ==>
  var m: Snoop;
  begin
    m := snoops[c].entry[0];
    PopSnoop(c);
    alias line: cores[c][m.addr] do
      if line.pending = HoldNoAllocate then
        error "snoop reached a core holding a no-allocate line";
      end;
      switch m.op
      case SnpShared:
        if !((line.state = E | line.state = M)
             & (line.pending = Quiet | line.pending = WaitWriteBack
                | line.pending = WaitEvict)) then
          error "SnpShared reached a core that is not the owner";
        end;
        if line.state = M then
          SendAck(c, SnpAckData, m.addr, m.id, true, line.data);
        else
          SendAck(c, SnpAck, m.addr, m.id, false, false);
        end;
        line.state := S;
      case SnpInvalidate:
        if line.state = M then
          SendAck(c, SnpAckData, m.addr, m.id, true, line.data);
        else
          SendAck(c, SnpAck, m.addr, m.id, false, false);
        end;
        line.state := I;
        -- keep the copy of a WriteBack in flight for its pull
        if line.pending != WaitWriteBack then
          undefine line.data;
        end;
      end;
    end;
  end;

end;

-- Slice admission

ruleset c: Core; t: Tracker do
  rule "slice admits request"
    requests[c].count > 0 & !Active(t)
  ==>
  var r: Request;
  begin
    r := requests[c].entry[0];
    PopRequest(c);
    alias tr: trackers[t] do
      tr.credit := r.op = ReadShared & PoolQuota > 0 & !pool.busy
                 & !exists u: Tracker do Active(u) & trackers[u].credit end;

      -- link behind the tail tracker of the line
      tr.linked := false;
      for u: Tracker do
        if Active(u) & trackers[u].addr = r.addr & IsTail(u) then
          tr.linked := true;
          tr.pred := u;
        end;
        tr.ahead[u] := Active(u) & trackers[u].addr = r.addr;
      end;

      tr.state := TrackerWait;
      tr.op := r.op;
      tr.core := c;
      tr.addr := r.addr;
      tr.holds := false;
      tr.noalloc := false;
      tr.victim := false;
      tr.reserved := false;
      tr.ackDirty := false;
      for k: Core do
        tr.acks[k] := false;
      end;
      if r.op = WriteBack then
        tr.pulled := false;
      end;
    end;
  end;
end;

-- Slice passes

ruleset t: Tracker do

  -- A WriteBack holds its way from its lookup, so the line cannot become a
  -- victim after the core has given its data to the pull
  rule "WriteBack looks up and pulls"
    Ready(t) & trackers[t].op = WriteBack
  ==>
  begin
    CheckOrder(t);
    alias tr: trackers[t] do
      if Hits(tr.addr) then
        tr.holds := true;
        tr.way := WayOf(tr.addr);
      end;
      SendResponse(tr.core, Pull, tr.addr, t, false, false, false);
      tr.state := TrackerPull;
    end;
  end;

  rule "WriteBack or Evict takes effect"
    (Ready(t) & trackers[t].op = Evict)
    | (trackers[t].state = TrackerPull & trackers[t].pulled)
  ==>
  var w: Way;
  begin
    if trackers[t].op = Evict then
      CheckOrder(t);
    end;
    alias tr: trackers[t] do
      if Hits(tr.addr) then
        w := WayOf(tr.addr);
        alias tag: tags[w] do
          if tag.mode = DirOwner & tag.owner = tr.core then
            -- only the recorded owner may write the line
            if tr.op = WriteBack then
              tag.data := tr.pullData;
              tag.dirty := true;
            end;
            ClearDirectory(w);
          elsif tag.mode = DirPool & !pool.bad & pool.sharers[tr.core] then
            pool.sharers[tr.core] := false;
            if !exists k: Core do pool.sharers[k] end then
              FreePool();
              ClearDirectory(w);
            end;
          end;
        end;
      end;
      SendResponse(tr.core, Comp, tr.addr, t, false, false, false);
      Retire(t);
    end;
  end;

  rule "read hits"
    Ready(t) & IsRead(trackers[t].op) & Hits(trackers[t].addr)
  ==>
  var w: Way;
  begin
    CheckOrder(t);
    alias tr: trackers[t] do
      w := WayOf(tr.addr);
      tr.holds := true;
      tr.way := w;
      alias tag: tags[w] do
        if tr.op = ReadShared then
          switch tag.mode
          case DirNone:
            tag.mode := DirOwner;
            tag.owner := tr.core;
            Respond(t, DataExclusive, true, tag.data);
            tr.state := TrackerCompAck;
          case DirOwner:
            if tag.owner = tr.core then
              error "owner reads its own line";
            end;
            tr.acks[tag.owner] := true;
            SendSnoop(tag.owner, SnpShared, tr.addr, RequestId(t));
            tr.state := TrackerSnoop;
          case DirPool:
            if !pool.bad then
              pool.sharers[tr.core] := true;
            end;
            Respond(t, DataShared, true, tag.data);
            tr.state := TrackerCompAck;
          case DirCluster:
            tag.clusters[ClusterOf(tr.core)] := true;
            Respond(t, DataShared, true, tag.data);
            tr.state := TrackerCompAck;
          end;
        else
          tr.exact := (tag.mode = DirOwner & tag.owner = tr.core)
                    | (tag.mode = DirPool & !pool.bad & pool.sharers[tr.core]);
          SnoopHolders(w, true, tr.core, SnpInvalidate, RequestId(t), tr.acks);
          if AnyOwed(tr.acks) then
            tr.state := TrackerSnoop;
          else
            Promote(t, tag.data);
          end;
        end;
      end;

      -- a pool credit is kept only by a read that snoops an owner
      if tr.state != TrackerSnoop then
        tr.credit := false;
      end;
    end;
  end;

  ruleset v: Way do
    rule "read misses and allocates"
      Ready(t) & IsRead(trackers[t].op) & !Hits(trackers[t].addr)
      & Eligible(v, t)
      & (!tags[v].valid
         | !exists u: Way do Eligible(u, t) & !tags[u].valid end)
      & (!NeedsWriteback(v) | EvictionEntryFree())
    ==>
    begin
      CheckOrder(t);
      alias tr: trackers[t] do
        tr.credit := false;
        tr.holds := true;
        tr.way := v;
        tr.buffer := ReadMemory(tr.addr);
        if tags[v].valid then
          tr.victim := true;
          tr.victimAddr := tags[v].addr;
          if NeedsWriteback(v) then
            tr.reserved := true;
            evictionReserved := true;
          end;
          SnoopHolders(v, false, tr.core, SnpInvalidate, RequestId(t), tr.acks);
        end;
        tr.state := TrackerEvict;
      end;
    end;
  end;

  rule "read misses without allocation"
    Ready(t) & IsRead(trackers[t].op) & !Hits(trackers[t].addr)
    & !exists u: Way do Eligible(u, t) end
    & (trackers[t].op = ReadShared | EvictionEntryFree())
  ==>
  begin
    CheckOrder(t);
    alias tr: trackers[t] do
      tr.credit := false;
      tr.noalloc := true;
      if tr.op = ReadShared then
        Respond(t, DataShared, true, ReadMemory(tr.addr));
      else
        -- the returned line goes to memory, so its entry is taken now
        tr.reserved := true;
        evictionReserved := true;
        Respond(t, DataUnique, true, ReadMemory(tr.addr));
      end;
      tr.state := TrackerCompAck;
    end;
  end;

  rule "snooped read completes"
    trackers[t].state = TrackerSnoop & !AnyOwed(trackers[t].acks)
  ==>
  var d: Value; o: Core;
  begin
    alias tr: trackers[t] do
    alias tag: tags[tr.way] do
      d := tag.data;
      if tr.ackDirty then
        d := tr.ackData;
        tag.data := d;
        tag.dirty := true;
        tr.ackDirty := false;
        undefine tr.ackData;
      end;
      if tr.op = ReadShared then
        o := tag.owner;
        ClearDirectory(tr.way);
        undefine tag.owner;
        if tr.credit then
          assert !pool.busy "pool credit found no free entry";
          pool.busy := true;
          pool.bad := false;
          for k: Core do
            pool.sharers[k] := k = o | k = tr.core;
          end;
          tag.mode := DirPool;
          tr.credit := false;
        else
          for k: Cluster do
            tag.clusters[k] := k = ClusterOf(o) | k = ClusterOf(tr.core);
          end;
          tag.mode := DirCluster;
        end;
        Respond(t, DataShared, true, d);
        tr.state := TrackerCompAck;
      else
        Promote(t, d);
      end;
    end;
    end;
  end;

  rule "fill completes"
    trackers[t].state = TrackerEvict & !AnyOwed(trackers[t].acks)
  ==>
  var d: Value; dirty: boolean;
  begin
    alias tr: trackers[t] do
    alias tag: tags[tr.way] do
      if tr.victim then
        d := tag.data;
        dirty := tag.dirty;
        if tr.ackDirty then
          d := tr.ackData;
          dirty := true;
          tr.ackDirty := false;
          undefine tr.ackData;
        end;
        if tag.mode = DirPool then
          FreePool();
        end;
        if dirty then
          assert tr.reserved "dirty victim without a writeback entry";
          PushWriteback(tr.victimAddr, d);
        end;
        if tr.reserved then
          tr.reserved := false;
          evictionReserved := false;
        end;
      end;
      undefine tag;
      tag.valid := true;
      tag.addr := tr.addr;
      tag.data := tr.buffer;
      tag.dirty := false;
      tag.mode := DirOwner;
      tag.owner := tr.core;
      if tr.op = ReadShared then
        Respond(t, DataExclusive, true, tr.buffer);
      else
        Respond(t, DataUnique, true, tr.buffer);
      end;
      undefine tr.buffer;
      tr.state := TrackerCompAck;
    end;
    end;
  end;

end;

-- Slice ack and write data sinks

ruleset c: Core do

  rule "slice takes ack or write data"
    acks[c].count > 0
  ==>
  var m: Ack;
  begin
    m := acks[c].entry[0];
    PopAck(c);
    switch m.op
    case CompAck, CompAckData:
      if m.id.deletion then
        error "CompAck for the maintenance tracker";
      end;
      alias tr: trackers[m.id.tracker] do
        if tr.state != TrackerCompAck | tr.core != c | tr.addr != m.addr then
          error "unexpected CompAck";
        end;
        if (m.op = CompAckData) != (tr.noalloc & tr.op != ReadShared) then
          error "CompAck type does not match the response";
        end;
        if m.op = CompAckData then
          PushWriteback(tr.addr, m.data);
          tr.reserved := false;
          evictionReserved := false;
        end;
        Retire(m.id.tracker);
      end;
    case WriteData:
      alias tr: trackers[m.id.tracker] do
        if m.id.deletion | tr.state != TrackerPull | tr.op != WriteBack
         | tr.core != c | tr.pulled then
          error "unexpected write data";
        end;
        tr.pulled := true;
        tr.pullData := m.data;
      end;
    case SnpAck, SnpAckData:
      if m.id.deletion then
        alias mt: maintenance do
          if mt.state != DeleteFlush | !mt.acks[c] then
            error "unexpected snoop ack for a deletion";
          end;
          mt.acks[c] := false;
          if m.op = SnpAckData & OwnedBy(DeletedWay, c) then
            if mt.ackDirty then
              error "two dirty acks for one deletion";
            end;
            mt.ackDirty := true;
            mt.ackData := m.data;
          end;
        end;
      else
        alias tr: trackers[m.id.tracker] do
          if (tr.state != TrackerSnoop & tr.state != TrackerEvict)
           | !tr.acks[c] then
            error "unexpected snoop ack";
          end;
          tr.acks[c] := false;
          if m.op = SnpAckData & OwnedBy(tr.way, c) then
            if tr.ackDirty then
              error "two dirty acks for one snoop";
            end;
            tr.ackDirty := true;
            tr.ackData := m.data;
          end;
        end;
      end;
    end;
  end;

end;

-- A spent budget ends a run, so an idle slice toggles a flag to tell that end
-- from a deadlock
rule "slice idles after the last request"
  issued = RequestBudget & Drained()
==>
begin
  idle := !idle;
end;

-- Pool vector error

rule "pool vector takes an uncorrectable error"
  PoolErrors & pool.busy & !pool.bad
==>
begin
  pool.bad := true;
  undefine pool.sharers;
end;

-- Deletion of one way

rule "deletion sets the deletion bit"
  Deletion & maintenance.state = DeleteIdle
==>
begin
  deleted[DeletedWay] := true;
  maintenance.state := DeleteArmed;
end;

rule "deletion takes the way"
  maintenance.state = DeleteArmed
  & !exists t: Tracker do
       Active(t) & (trackers[t].holds & trackers[t].way = DeletedWay
                    | tags[DeletedWay].valid
                      & trackers[t].addr = tags[DeletedWay].addr)
     end
==>
begin
  alias mt: maintenance do
    if tags[DeletedWay].valid then
      mt.ackDirty := false;
      mt.reserved := NeedsWriteback(DeletedWay);
      SnoopHolders(DeletedWay, false, 0, SnpInvalidate, DeletionId(), mt.acks);
      mt.state := DeleteFlush;
    else
      mt.state := DeleteDone;
    end;
  end;
end;

rule "deletion flushes the way"
  maintenance.state = DeleteFlush & !AnyOwed(maintenance.acks)
==>
var d: Value; dirty: boolean;
begin
  alias mt: maintenance do
  alias tag: tags[DeletedWay] do
    d := tag.data;
    dirty := tag.dirty;
    if mt.ackDirty then
      d := mt.ackData;
      dirty := true;
    end;
    if tag.mode = DirPool then
      FreePool();
    end;
    if dirty then
      assert mt.reserved "dirty deleted line without a writeback entry";
      PushWriteback(tag.addr, d);
    end;
    undefine tag;
    tag.valid := false;
    undefine mt;
    mt.state := DeleteDone;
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
           tags[w].valid & tags[w].addr = a & Covers(w, c)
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
    (tags[w].valid & tags[w].mode = DirNone)
    -> tags[w].data
  end;

invariant "memory holds the latest data of an absent line"
  forall a: Address do
    (!Hits(a)
     & !exists c: Core do cores[c][a].pending = HoldNoAllocate end
     & !exists t: Tracker do
          Active(t) & trackers[t].addr = a & trackers[t].noalloc
          & trackers[t].op != ReadShared
        end)
    -> ReadMemory(a)
  end;

invariant "a deleted way is never allocated"
  maintenance.state = DeleteDone
  -> (!tags[DeletedWay].valid
      & !exists t: Tracker do
           Active(t) & trackers[t].holds & trackers[t].way = DeletedWay
         end);

-- Scenarios the run must reach

cover "victim back-invalidation in flight"
  exists t: Tracker do
    trackers[t].state = TrackerEvict & trackers[t].victim
    & AnyOwed(trackers[t].acks)
  end;

cover "deletion back-invalidates while a request is in flight"
  !Deletion
  | maintenance.state = DeleteFlush & AnyOwed(maintenance.acks)
  & exists t: Tracker do Active(t) end;

cover "deletion waits for a holder"
  !Deletion
  | maintenance.state = DeleteArmed
  & exists t: Tracker do
      Active(t) & trackers[t].holds & trackers[t].way = DeletedWay
    end;

cover "deletion back-invalidates a dirty owner"
  !Deletion
  | maintenance.state = DeleteFlush & tags[DeletedWay].mode = DirOwner
  & exists c: Core do
      cores[c][tags[DeletedWay].addr].state = M
    end;

cover "no-allocate line held by a core"
  exists c: Core do
    exists a: Address do
      cores[c][a].pending = HoldNoAllocate & cores[c][a].state = M
    end
  end;

cover "no-allocate DataShared in flight"
  exists c: Core do
    responses[c].count > 0 & responses[c].entry[0].op = DataShared
    & responses[c].entry[0].noalloc
  end;

cover "line shared through the pool"
  PoolQuota = 0
  | exists w: Way do tags[w].valid & tags[w].mode = DirPool end;

cover "line falls back to the cluster vector"
  exists w: Way do tags[w].valid & tags[w].mode = DirCluster end;

cover "bad pool vector in use"
  !PoolErrors | pool.busy & pool.bad;

cover "WriteBack from a core that lost its line"
  exists c: Core do
    exists a: Address do
      cores[c][a].pending = WaitWriteBack & cores[c][a].state = I
      & cores[c][a].pulled
    end
  end;

cover "upgrade from a core that lost its copy"
  exists c: Core do
    exists a: Address do
      cores[c][a].pending = WaitUpgrade & cores[c][a].state = I
    end
  end;

cover "dataless upgrade completion in flight"
  PoolQuota = 0
  | exists c: Core do
    responses[c].count > 0 & responses[c].entry[0].op = Comp
    & cores[c][responses[c].entry[0].addr].pending = WaitUpgrade
  end;

cover "dirty ack data held by a tracker"
  exists t: Tracker do Active(t) & trackers[t].ackDirty end;

cover "a request waits behind another on its line"
  exists t: Tracker do Active(t) & trackers[t].linked end;
