-- ============================================================================
-- crl_sequencer.m
-- Fair sequencer release protocol and merge tree
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  NumPorts     : 2;
  ControlPort  : NumPorts;
  NumInputs    : NumPorts + 1;
  QueueDepth   : 2;
  ControlDepth : 1;
  MaxMessages  : 3;
  MaxAdmin     : 2;
  MaxStamp     : 3;
  FarStamp     : MaxStamp + 1;
  SkewWindow   : 1;
  FutureBound  : 1;
  EndTime      : MaxStamp + SkewWindow + 1;

-- FarStamp stands for any stamp beyond the last time the run reaches, such as
-- a gateway clock fault that sends all ones. The idle bound stops at
-- FarStamp at the end of a run, so a queued far frame is never released.

type
  Port      : 0..NumPorts-1;
  Input     : 0..NumPorts;
  Stamp     : 0..FarStamp;
  Time      : 0..EndTime;
  Serial    : 0..MaxMessages;
  Priority  : 0..NumPorts;
  QueueSize : 0..QueueDepth;

  MessageKind : enum { Order, MassCancel, Admin };
  FrameKind   : enum { FrameOrder, FrameHeartbeat, FrameSessionDown };

  Message : record
    source : Input;
    stamp  : Stamp;
    kind   : MessageKind;
    late   : boolean;
    serial : Serial;
  end;

  Queue : record
    count : QueueSize;
    entry : array [0..QueueDepth-1] of Message;
  end;

  NodeBuffer : record
    full : boolean;
    msg  : Message;
  end;

  PortState : record
    latest        : Stamp;
    sessionUp     : boolean;
    accepted      : Serial;
    released      : Serial;
    cancelRelease : boolean;
  end;

  Key : record
    stamp    : Stamp;
    priority : Priority;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  now          : Time;
  port         : array [Port] of PortState;
  queue        : array [Input] of Queue;
  adminSent    : Serial;
  adminRelease : Serial;
  pairNode     : NodeBuffer;
  rootNode     : NodeBuffer;
  anyRelease   : boolean;
  lastKey      : Key;
  lastSource   : Input;

-- ----------------------------------------------------------------------------
-- Keys and bounds
-- ----------------------------------------------------------------------------

-- The first input in the tie order is the stamp modulo NumInputs, so every
-- node resolves a tie from the two stamps alone.
function TiePriority(stamp : Stamp; source : Input) : Priority;
begin
  return (source + NumInputs - (stamp % NumInputs)) % NumInputs;
end;

function KeyOf(msg : Message) : Key;
var key : Key;
begin
  key.stamp    := msg.stamp;
  key.priority := TiePriority(msg.stamp, msg.source);
  return key;
end;

function KeyLess(a : Key; b : Key) : boolean;
begin
  return a.stamp < b.stamp | (a.stamp = b.stamp & a.priority < b.priority);
end;

function IdleBound() : Stamp;
begin
  if now < SkewWindow then
    return 0;
  else
    return now - SkewWindow;
  end;
end;

function Watermark(source : Input) : Stamp;
begin
  if source = ControlPort then
    if now > FarStamp then return FarStamp; else return now; end;
  end;
  if port[source].latest > IdleBound() then
    return port[source].latest;
  else
    return IdleBound();
  end;
end;

function Min(a : Stamp; b : Stamp) : Stamp;
begin
  if a < b then return a; else return b; end;
end;

-- Lower bound on every stamp a leaf or node can still pass upward
function LeafBound(source : Input) : Stamp;
begin
  if queue[source].count > 0 then
    return queue[source].entry[0].stamp;
  else
    return Watermark(source);
  end;
end;

function PairBound() : Stamp;
begin
  if pairNode.full then
    return pairNode.msg.stamp;
  else
    return Min(LeafBound(0), LeafBound(1));
  end;
end;

-- ----------------------------------------------------------------------------
-- Queue helpers
-- ----------------------------------------------------------------------------

procedure Push(source : Input; msg : Message);
var depth : QueueSize;
begin
  if source = ControlPort then depth := ControlDepth; else depth := QueueDepth; end;
  assert queue[source].count < depth "push into a full port queue";
  queue[source].entry[queue[source].count] := msg;
  queue[source].count := queue[source].count + 1;
end;

function Pop(source : Input) : Message;
var msg : Message;
begin
  assert queue[source].count > 0 "pop from an empty port queue";
  msg := queue[source].entry[0];
  for i : 0..QueueDepth-2 do
    queue[source].entry[i] := queue[source].entry[i+1];
  end;
  queue[source].count := queue[source].count - 1;
  undefine queue[source].entry[queue[source].count];
  return msg;
end;

-- Late frames are raised to the port watermark and flagged
procedure Enqueue(p : Port; stamp : Stamp; kind : MessageKind);
var msg : Message;
begin
  msg.source := p;
  msg.kind   := kind;
  msg.serial := port[p].accepted;
  if stamp < Watermark(p) then
    msg.stamp := Watermark(p);
    msg.late  := true;
  else
    msg.stamp := stamp;
    msg.late  := false;
  end;
  port[p].latest   := msg.stamp;
  port[p].accepted := port[p].accepted + 1;
  Push(p, msg);
end;

-- ----------------------------------------------------------------------------
-- Release checks
-- ----------------------------------------------------------------------------

procedure Release(msg : Message);
var key : Key;
begin
  key := KeyOf(msg);
  if anyRelease then
    assert !KeyLess(key, lastKey) "release out of (stamp, priority) order";
    assert !(key = lastKey) | msg.source = lastSource "two inputs share one key";
  end;
  anyRelease := true;
  lastKey    := key;
  lastSource := msg.source;

  if msg.source = ControlPort then
    assert msg.kind = Admin "gateway message on the control port";
    assert msg.serial = adminRelease "admin message lost or duplicated";
    adminRelease := adminRelease + 1;
  else
    assert msg.kind != Admin "admin message on a gateway port";
    assert msg.serial = port[msg.source].released "message lost or duplicated";
    assert !(msg.kind = Order & port[msg.source].cancelRelease)
      "order released after its session mass cancel";
    port[msg.source].released := port[msg.source].released + 1;
    if msg.kind = MassCancel then
      port[msg.source].cancelRelease := true;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Reference release rule
-- ----------------------------------------------------------------------------

-- Oldest message of an input anywhere in the tree
function HasPending(source : Input) : boolean;
begin
  return (rootNode.full & rootNode.msg.source = source)
       | (pairNode.full & pairNode.msg.source = source)
       | queue[source].count > 0;
end;

function OldestPending(source : Input) : Message;
begin
  if rootNode.full & rootNode.msg.source = source then return rootNode.msg; end;
  if pairNode.full & pairNode.msg.source = source then return pairNode.msg; end;
  return queue[source].entry[0];
end;

-- The smallest pending message is due once every input with nothing pending
-- has a watermark strictly above its stamp.
function SomethingDue() : boolean;
var best    : Message;
var found   : boolean;
var allowed : boolean;
begin
  found := false;
  for s : Input do
    if HasPending(s) then
      if !found | KeyLess(KeyOf(OldestPending(s)), KeyOf(best)) then
        best  := OldestPending(s);
        found := true;
      end;
    end;
  end;
  if !found then return false; end;
  allowed := true;
  for s : Input do
    if !HasPending(s) & Watermark(s) <= best.stamp then
      allowed := false;
    end;
  end;
  return allowed;
end;

-- ----------------------------------------------------------------------------
-- Merge tree moves
-- ----------------------------------------------------------------------------

-- A head moves up when the other side has a larger head, or has no head and
-- a bound strictly above the stamp.
function PairCanTake(side : Port) : boolean;
var other : Port;
begin
  other := 1 - side;
  if pairNode.full | queue[side].count = 0 then return false; end;
  if queue[other].count > 0 then
    return KeyLess(KeyOf(queue[side].entry[0]), KeyOf(queue[other].entry[0]));
  end;
  return Watermark(other) > queue[side].entry[0].stamp;
end;

function RootCanTakePair() : boolean;
begin
  if rootNode.full | !pairNode.full then return false; end;
  if queue[ControlPort].count > 0 then
    return KeyLess(KeyOf(pairNode.msg), KeyOf(queue[ControlPort].entry[0]));
  end;
  return Watermark(ControlPort) > pairNode.msg.stamp;
end;

function RootCanTakeControl() : boolean;
begin
  if rootNode.full | queue[ControlPort].count = 0 then return false; end;
  if pairNode.full then
    return KeyLess(KeyOf(queue[ControlPort].entry[0]), KeyOf(pairNode.msg));
  end;
  return PairBound() > queue[ControlPort].entry[0].stamp;
end;

function Settled() : boolean;
begin
  return !rootNode.full & !PairCanTake(0) & !PairCanTake(1)
       & !RootCanTakePair() & !RootCanTakeControl();
end;

function Drained() : boolean;
begin
  return !rootNode.full & !pairNode.full
       & queue[0].count = 0 & queue[1].count = 0 & queue[ControlPort].count = 0;
end;

-- ----------------------------------------------------------------------------
-- Start
-- ----------------------------------------------------------------------------

procedure Restart();
begin
  now := 0;
  for p : Port do
    port[p].latest        := 0;
    port[p].sessionUp     := true;
    port[p].accepted      := 0;
    port[p].released      := 0;
    port[p].cancelRelease := false;
  end;
  for s : Input do
    queue[s].count := 0;
    undefine queue[s].entry;
  end;
  adminSent    := 0;
  adminRelease := 0;
  pairNode.full := false;
  undefine pairNode.msg;
  rootNode.full := false;
  undefine rootNode.msg;
  anyRelease := false;
  undefine lastKey;
  undefine lastSource;
end;

startstate "reset"
begin
  Restart();
end;

-- ----------------------------------------------------------------------------
-- Gateway frames
-- ----------------------------------------------------------------------------

-- Every frame kind at every stamp, including stamps that go backwards and
-- far-future stamps, must be handled by ingress.
ruleset p : Port; kind : FrameKind; stamp : Stamp do
  rule "gateway frame"
    now < EndTime & queue[p].count < QueueDepth
    & port[p].accepted < MaxMessages
  ==>
  begin
    if stamp = FarStamp | stamp > now + FutureBound then
      -- rejected as FUTURE_TIMESTAMP, previous stamp unchanged
    elsif stamp < port[p].latest then
      -- rejected as going backwards
    else
      switch kind
      case FrameHeartbeat:
        port[p].latest := stamp;
      case FrameOrder:
        if port[p].sessionUp then
          Enqueue(p, stamp, Order);
        end;
      case FrameSessionDown:
        if port[p].sessionUp then
          port[p].sessionUp := false;
          Enqueue(p, stamp, MassCancel);
        end;
      else
        error "unexpected frame kind";
      end;
    end;
  end;
endruleset;

-- A failed port or heartbeat timeout queues the mass cancel behind the
-- frames already accepted, stamped with the latest stamp of the port. That
-- stamp can be below the idle bound, so it is raised like a late frame.
ruleset p : Port do
  rule "control cancel-on-disconnect"
    now < EndTime & port[p].sessionUp & queue[p].count < QueueDepth
    & port[p].accepted < MaxMessages
  ==>
  begin
    port[p].sessionUp := false;
    Enqueue(p, port[p].latest, MassCancel);
  end;
endruleset;

rule "admin mailbox"
  now <= MaxStamp & queue[ControlPort].count < ControlDepth
  & adminSent < MaxAdmin
==>
var msg : Message;
begin
  msg.source := ControlPort;
  msg.stamp  := now;
  msg.kind   := Admin;
  msg.late   := false;
  msg.serial := adminSent;
  adminSent  := adminSent + 1;
  Push(ControlPort, msg);
end;

-- ----------------------------------------------------------------------------
-- Tree and release
-- ----------------------------------------------------------------------------

ruleset side : Port do
  rule "pair node takes head"
    PairCanTake(side)
  ==>
  begin
    pairNode.msg  := Pop(side);
    pairNode.full := true;
  end;
endruleset;

rule "root takes pair head"
  RootCanTakePair()
==>
begin
  rootNode.msg  := pairNode.msg;
  rootNode.full := true;
  pairNode.full := false;
  undefine pairNode.msg;
end;

rule "root takes control head"
  RootCanTakeControl()
==>
begin
  rootNode.msg  := Pop(ControlPort);
  rootNode.full := true;
end;

rule "release"
  rootNode.full
==>
begin
  Release(rootNode.msg);
  rootNode.full := false;
  undefine rootNode.msg;
end;

-- ----------------------------------------------------------------------------
-- Time
-- ----------------------------------------------------------------------------

-- The tree settles between time steps. Its latency is a few cycles, far
-- below the resolution of the abstract stamps.
rule "time advances"
  now < EndTime & Settled()
==>
begin
  now := now + 1;
end;

rule "next run"
  now = EndTime & Drained()
==>
begin
  Restart();
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "settled tree leaves nothing due"
  Settled() -> !SomethingDue();

invariant "run ends drained"
  (now = EndTime & Settled()) -> Drained();

invariant "release counts bounded"
  forall p : Port do port[p].released <= port[p].accepted end
  & adminRelease <= adminSent;

-- No liveness property is needed. Time can always advance once the tree has
-- settled, and the run-end invariant requires a settled tree at the last
-- time step to be empty, so every state can reach the "next run" rule.
