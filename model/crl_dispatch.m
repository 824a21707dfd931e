-- ============================================================================
-- crl_dispatch.m
-- Dispatch, park and reorder pipeline per op slot
-- ============================================================================

-- One rule firing is one 4-cycle op slot. The issue choice is made from the
-- state at the start of the slot. Then the retire FIFO drains, retire runs,
-- the oldest op completes, the pipeline shifts, the chosen op issues and the
-- sequencer may release one message.

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  MaxInFlight    : 3;
  NumInstruments : 2;
  PipeDepth      : 3;
  FifoDepth      : 2;
  EntryRecords   : 2;
  NonHeadOps     : 2;
  MaxMessages    : 6;
  SweepOps       : 3;
  MassCancelOps  : 2;
  MaxOps         : 3;
  NoIssue        : MaxInFlight;

type
  Entry      : 0..MaxInFlight-1;
  Occupancy  : 0..MaxInFlight;
  Instrument : 0..NumInstruments-1;
  Serial     : 0..MaxMessages;
  OpCount    : 0..MaxOps;
  RecordIdx  : 0..MaxOps+1;
  Stage      : 0..PipeDepth-1;
  FifoCount  : 0..FifoDepth;
  Stored     : 0..EntryRecords;
  Choice     : 0..MaxInFlight;

  -- Order: one op. Sweep: an aggressor that fills across levels.
  -- StateChange: a trading state change such as a halt, one op.
  -- MassCancel and Config are barriers. Reject failed in the front.
  -- PoolWait: a new order that found no free slot in the front.
  Kind : enum { Order, Sweep, StateChange, MassCancel, Config, Reject, PoolWait };

  -- Parked is a non-head message that has run its two ops. FrontWait is an
  -- order held in the front until it is the head.
  Phase : enum { FrontWait, Waiting, Active, Parked, Complete };

  WindowEntry : record
    serial      : Serial;
    kind        : Kind;
    instrument  : Instrument;
    expectState : boolean;
    phase       : Phase;
    opsTotal    : OpCount;
    opsIssued   : OpCount;
    opsDone     : OpCount;
    results     : RecordIdx;
    stored      : Stored;
    inputOut    : boolean;
    resultsOut  : RecordIdx;
  end;

  PipeSlot : record
    busy  : boolean;
    entry : Entry;
  end;

  Scoreboard : record
    busy  : boolean;
    owner : Entry;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  window      : array [Entry] of WindowEntry;
  head        : Entry;
  occupied    : Occupancy;
  pipe        : array [Stage] of PipeSlot;
  board       : array [Instrument] of Scoreboard;
  halted      : array [Instrument] of boolean;
  releaseHalt : array [Instrument] of boolean;
  fifoCount   : FifoCount;
  released    : Serial;
  outSerial   : Serial;
  outRecord   : RecordIdx;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function Age(e : Entry) : Occupancy;
begin
  return (e + MaxInFlight - head) % MaxInFlight;
end;

function InWindow(e : Entry) : boolean;
begin
  return Age(e) < occupied;
end;

function IsBarrier(k : Kind) : boolean;
begin
  return k = MassCancel | k = Config;
end;

function IsInstrumentMessage(k : Kind) : boolean;
begin
  return k = Order | k = Sweep | k = StateChange | k = PoolWait;
end;

function PipeEmpty() : boolean;
begin
  return forall s : Stage do !pipe[s].busy end;
end;

function InFlight(e : Entry) : OpCount;
var n : OpCount;
begin
  n := 0;
  for s : Stage do
    if pipe[s].busy & pipe[s].entry = e then n := n + 1; end;
  end;
  return n;
end;

-- The head issues only when every result it has in flight has a place,
-- in its own two record slots or in free space of the retire FIFO.
function HeadHasRoom() : boolean;
var room  : 0..EntryRecords+FifoDepth;
var spare : FifoCount;
begin
  spare := FifoDepth - fifoCount;
  if !window[head].inputOut then
    if spare > 0 then spare := spare - 1; end;
  end;
  room := EntryRecords + spare;
  return window[head].stored + InFlight(head) + 1 <= room;
end;

-- Issued and parked messages hold their instrument through the scoreboard.
-- The window scan adds older waiting messages and unfinished barriers.
function HeldByOlder(e : Entry) : boolean;
var blocked : boolean;
begin
  blocked := false;
  for o : Entry do
    if InWindow(o) & Age(o) < Age(e) & window[o].phase != Complete then
      if IsBarrier(window[o].kind) then
        blocked := true;
      end;
      if IsInstrumentMessage(window[o].kind) & IsInstrumentMessage(window[e].kind)
         & window[o].instrument = window[e].instrument & window[o].phase = Waiting then
        blocked := true;
      end;
    end;
  end;
  return blocked;
end;

function CanIssue(e : Entry) : boolean;
var w : WindowEntry;
begin
  if !InWindow(e) then return false; end;
  w := window[e];
  switch w.phase
  case FrontWait:
    return false;
  case Waiting:
    if IsBarrier(w.kind) then
      return e = head & PipeEmpty();
    end;
    if w.kind = Reject then return false; end;
    if board[w.instrument].busy | HeldByOlder(e) then return false; end;
    if e = head then return HeadHasRoom(); end;
    return true;
  case Active:
    if w.opsIssued = w.opsTotal then return false; end;
    if e = head then return HeadHasRoom(); end;
    return w.opsIssued < NonHeadOps;
  case Parked:
    return e = head & HeadHasRoom();
  case Complete:
    return false;
  end;
end;

-- Any entry that can issue may take the slot, which covers every arbiter
-- policy, except that the head always wins when it can issue.
function PickAllowed(pick : Choice) : boolean;
begin
  if pick = NoIssue then
    return forall e : Entry do !CanIssue(e) end;
  end;
  return CanIssue(pick) & (pick = head | !CanIssue(head));
end;

-- ----------------------------------------------------------------------------
-- Retire stream
-- ----------------------------------------------------------------------------

function ResultCount(e : Entry) : RecordIdx;
begin
  if window[e].kind = Reject then return 1; else return window[e].opsTotal; end;
end;

procedure PushOut(e : Entry; index : RecordIdx);
begin
  assert fifoCount < FifoDepth "push into a full retire FIFO";
  assert e = head "record leaves from an entry that is not the head";
  assert window[e].serial = outSerial "retire out of sequence order";
  assert index = outRecord "record lost, duplicated or out of order";
  fifoCount := fifoCount + 1;
  if index = ResultCount(e) then
    outSerial := outSerial + 1;
    outRecord := 0;
  else
    outRecord := outRecord + 1;
  end;
end;

procedure Retire();
var moving : boolean;
begin
  moving := true;
  while moving do
    moving := false;
    if occupied > 0 & fifoCount < FifoDepth then
      if !window[head].inputOut then
        PushOut(head, 0);
        window[head].inputOut := true;
        moving := true;
      elsif window[head].stored > 0 then
        PushOut(head, window[head].resultsOut + 1);
        window[head].resultsOut := window[head].resultsOut + 1;
        window[head].stored     := window[head].stored - 1;
        moving := true;
      end;
    end;
    if occupied > 0 then
      if window[head].phase = Complete & window[head].inputOut
         & window[head].resultsOut = ResultCount(head) then
        undefine window[head];
        head     := (head + 1) % MaxInFlight;
        occupied := occupied - 1;
        moving   := true;
      end;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Op completion and issue
-- ----------------------------------------------------------------------------

procedure FinishOp(e : Entry);
var w : WindowEntry;
begin
  w := window[e];
  assert InWindow(e) "result for an empty window entry";
  assert w.phase = Active | w.phase = Parked "result for an entry that has no op issued";
  assert w.opsDone < w.opsIssued "result without an issued op";

  if w.kind = StateChange then
    halted[w.instrument] := !halted[w.instrument];
  end;

  w.opsDone := w.opsDone + 1;
  w.results := w.results + 1;
  if w.opsDone = w.opsTotal then
    w.phase := Complete;
    if IsInstrumentMessage(w.kind) then
      assert board[w.instrument].busy & board[w.instrument].owner = e
        "scoreboard released by a message that does not hold it";
      board[w.instrument].busy := false;
      undefine board[w.instrument].owner;
    end;
  end;
  window[e] := w;

  -- Head records stream through once its stored records have drained
  if e = head & window[e].inputOut & window[e].stored = 0 & fifoCount < FifoDepth then
    PushOut(e, window[e].resultsOut + 1);
    window[e].resultsOut := window[e].resultsOut + 1;
  else
    assert window[e].stored < EntryRecords "result record with no free slot";
    window[e].stored := window[e].stored + 1;
  end;
end;

procedure IssueOp(e : Entry);
var w : WindowEntry;
begin
  w := window[e];
  assert e = head | w.opsIssued < NonHeadOps "non-head message runs a third op";

  if IsInstrumentMessage(w.kind) then
    assert halted[w.instrument] = w.expectState
      "op sees a trading state other than at its sequence point";
    for o : Entry do
      if InWindow(o) & Age(o) < Age(e) & IsInstrumentMessage(window[o].kind)
         & window[o].instrument = w.instrument then
        assert window[o].phase = Complete "op overtakes an older message on its instrument";
      end;
    end;
    for s : Stage do
      if pipe[s].busy & pipe[s].entry != e then
        assert !(IsInstrumentMessage(window[pipe[s].entry].kind)
                 & window[pipe[s].entry].instrument = w.instrument)
          "two messages in the pipeline on one instrument";
      end;
    end;
    if w.phase = Waiting then
      assert !board[w.instrument].busy "issue onto a busy instrument";
      board[w.instrument].busy  := true;
      board[w.instrument].owner := e;
    end;
  end;
  if IsBarrier(w.kind) then
    assert e = head "barrier issues behind an older message";
  end;

  w.opsIssued := w.opsIssued + 1;
  if w.opsIssued < w.opsTotal & e != head & w.opsIssued = NonHeadOps then
    w.phase := Parked;
  else
    w.phase := Active;
  end;
  window[e] := w;
  pipe[0].busy  := true;
  pipe[0].entry := e;
end;

-- ----------------------------------------------------------------------------
-- Sequencer release
-- ----------------------------------------------------------------------------

-- The front holds every younger message behind a config barrier until it
-- retires, and behind an order that waits for a slot.
function FrontHeld() : boolean;
begin
  return exists e : Entry do
    InWindow(e) & (window[e].kind = Config | window[e].phase = FrontWait)
  end;
end;

procedure Release(k : Kind; i : Instrument);
var e : Entry;
var w : WindowEntry;
begin
  assert occupied < MaxInFlight "release into a full reorder buffer";
  e := (head + occupied) % MaxInFlight;
  w.serial     := released;
  w.kind       := k;
  w.phase      := Waiting;
  w.opsIssued  := 0;
  w.opsDone    := 0;
  w.results    := 0;
  w.stored     := 0;
  w.inputOut   := false;
  w.resultsOut := 0;
  switch k
  case Order, StateChange, Config, PoolWait:
    w.opsTotal := 1;
  case Sweep:
    w.opsTotal := SweepOps;
  case MassCancel:
    w.opsTotal := MassCancelOps;
  case Reject:
    w.opsTotal := 0;
  end;
  if IsInstrumentMessage(k) then
    w.instrument  := i;
    w.expectState := releaseHalt[i];
    if k = StateChange then
      releaseHalt[i] := !releaseHalt[i];
    end;
  end;
  if k = Reject then
    w.phase   := Complete;
    w.results := 1;
    w.stored  := 1;
  end;
  if k = PoolWait then
    w.phase := FrontWait;
  end;
  window[e] := w;
  occupied  := occupied + 1;
  released  := released + 1;
end;

-- ----------------------------------------------------------------------------
-- Slot
-- ----------------------------------------------------------------------------

procedure Slot(pick : Choice; arrive : boolean; k : Kind; i : Instrument; drain : FifoCount);
begin
  fifoCount := fifoCount - drain;
  Retire();

  if pipe[PipeDepth-1].busy then
    FinishOp(pipe[PipeDepth-1].entry);
  end;
  for s := PipeDepth-1 to 1 by -1 do
    pipe[s] := pipe[s-1];
  end;
  pipe[0].busy := false;
  undefine pipe[0].entry;

  Retire();

  -- With no slot returned by the time it is the head, the order is rejected
  if occupied > 0 then
    if window[head].phase = FrontWait then
      window[head].phase   := Complete;
      window[head].results := 1;
      window[head].stored  := 1;
    end;
  end;

  if pick != NoIssue then
    IssueOp(pick);
  end;

  if arrive then
    Release(k, i);
  end;
end;

procedure Restart();
begin
  undefine window;
  head     := 0;
  occupied := 0;
  for s : Stage do
    pipe[s].busy := false;
    undefine pipe[s].entry;
  end;
  for i : Instrument do
    board[i].busy := false;
    undefine board[i].owner;
    halted[i]      := false;
    releaseHalt[i] := false;
  end;
  fifoCount := 0;
  released  := 0;
  outSerial := 0;
  outRecord := 0;
end;

startstate "reset"
begin
  Restart();
end;

ruleset pick : Choice; drain : FifoCount do
  rule "slot, nothing released"
    drain <= fifoCount & PickAllowed(pick)
  ==>
  begin
    Slot(pick, false, Order, 0, drain);
  end;
endruleset;

ruleset pick : Choice; k : Kind; i : Instrument; drain : FifoCount do
  rule "slot, message released"
    (IsInstrumentMessage(k) | i = 0) & drain <= fifoCount & occupied < MaxInFlight
    & released < MaxMessages & !FrontHeld() & PickAllowed(pick)
  ==>
  begin
    Slot(pick, true, k, i, drain);
  end;
endruleset;

rule "next run"
  released = MaxMessages & occupied = 0 & fifoCount = 0
==>
begin
  Restart();
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "scoreboard matches window"
  forall i : Instrument do
    board[i].busy = exists e : Entry do
      InWindow(e) & IsInstrumentMessage(window[e].kind) & window[e].instrument = i
      & (window[e].phase = Active | window[e].phase = Parked)
    end
  end;

invariant "one message in flight per instrument"
  forall e : Entry do forall f : Entry do
    (e != f & InWindow(e) & InWindow(f)
     & IsInstrumentMessage(window[e].kind) & IsInstrumentMessage(window[f].kind)
     & window[e].instrument = window[f].instrument
     & (window[e].phase = Active | window[e].phase = Parked))
    -> !(window[f].phase = Active | window[f].phase = Parked)
  end end;

invariant "barrier at head finds the pipeline empty"
  (occupied > 0 & IsBarrier(window[head].kind) & window[head].phase = Waiting)
  -> PipeEmpty();

invariant "nothing lost"
  outSerial <= released;

-- No liveness property is needed. Every slot that changes the state moves
-- an op, a record or a message forward, so a run that never reaches a state
-- where every slot repeats the same state ends in the "next run" rule. The
-- deadlock check catches the other case.
