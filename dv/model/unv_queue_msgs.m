-- Host and controller messages of the NVMe submission and completion queues.

const
  VARIANT: 0;          -- 0 is the design, others remove one fix for a negative run
                       -- 1 MSI-X off the ordered channel, 2 SQ head from the fetch head, 3 data off the ordered channel
  SQ_COUNT: 2;
  SQ_SIZE: 3;
  CQ_SIZE: 2;
  CID_COUNT: 2;        -- command identifiers the host uses per SQ
  CONTEXT_COUNT: 2;
  CHANNEL_DEPTH: 2;    -- ordered host write channel
  DOORBELL_DEPTH: 2;

type
  SqId: 0..SQ_COUNT-1;
  SqIndex: 0..SQ_SIZE-1;
  CqIndex: 0..CQ_SIZE-1;
  Cid: 0..CID_COUNT-1;
  ContextId: scalarset(CONTEXT_COUNT);
  ChannelSlot: 0..CHANNEL_DEPTH-1;
  ChannelCount: 0..CHANNEL_DEPTH;
  DoorbellSlot: 0..DOORBELL_DEPTH-1;
  DoorbellCount: 0..DOORBELL_DEPTH;
  IrqCount: 0..CONTEXT_COUNT;

  HostCommandState: enum { CMD_IDLE, CMD_SUBMITTED, CMD_DATA, CMD_CQE };
  ContextState: enum { CTX_FREE, CTX_READING, CTX_LANDED, CTX_EXEC, CTX_DATA, CTX_CQE };
  WriteKind: enum { WR_DATA, WR_CQE, WR_MSIX };
  DoorbellKind: enum { DB_SQ_TAIL, DB_CQ_HEAD };

  CqEntry: record
    phase: boolean;
    sq: SqId;
    cid: Cid;
    sqHead: SqIndex;
  end;

  HostWrite: record
    kind: WriteKind;
    sq: SqId;
    cid: Cid;
    slot: CqIndex;
    phase: boolean;
    sqHead: SqIndex;
  end;

  DoorbellWrite: record
    kind: DoorbellKind;
    sq: SqId;
    sqTail: SqIndex;
    cqHead: CqIndex;
  end;

  Context: record
    state: ContextState;
    sq: SqId;
    slot: SqIndex;
    cid: Cid;
  end;

var
  -- HOST MEMORY AND DRIVER
  sqMemory: array [SqId] of array [SqIndex] of Cid;
  sqFresh: array [SqId] of array [SqIndex] of boolean;  -- published and not yet read
  hostTail: array [SqId] of SqIndex;
  hostSqHead: array [SqId] of SqIndex;
  hostCommand: array [SqId] of array [Cid] of HostCommandState;
  cqMemory: array [CqIndex] of CqEntry;
  cqHostOwned: array [CqIndex] of boolean;  -- written and not yet released by the host
  hostCqHead: CqIndex;
  hostPhase: boolean;

  -- CONTROLLER
  sqTail: array [SqId] of SqIndex;
  fetchHead: array [SqId] of SqIndex;
  deliveredHead: array [SqId] of SqIndex;
  context: array [ContextId] of Context;
  cqHead: CqIndex;
  cqTail: CqIndex;
  cqPhase: boolean;

  -- LINKS
  channel: array [ChannelSlot] of HostWrite;
  channelCount: ChannelCount;
  doorbell: array [DoorbellSlot] of DoorbellWrite;
  doorbellCount: DoorbellCount;
  dataBypass: array [SqId] of array [Cid] of boolean;   -- VARIANT 3 only
  irqBypass: array [SqId] of array [Cid] of IrqCount;   -- VARIANT 1 only
  irqOwed: array [SqId] of array [Cid] of IrqCount;     -- CQEs landed ahead of their interrupt

-- RING ARITHMETIC

function SqNext(index: SqIndex): SqIndex;
begin
  return (index + 1) % SQ_SIZE;
end;

function SqDistance(origin: SqIndex; target: SqIndex): SqIndex;
begin
  return (target + SQ_SIZE - origin) % SQ_SIZE;
end;

function CqNext(index: CqIndex): CqIndex;
begin
  return (index + 1) % CQ_SIZE;
end;

function CqDistance(origin: CqIndex; target: CqIndex): CqIndex;
begin
  return (target + CQ_SIZE - origin) % CQ_SIZE;
end;

function ReadOutstanding(sq: SqId; slot: SqIndex): boolean;
begin
  return exists k: ContextId do
    context[k].state = CTX_READING & context[k].sq = sq & context[k].slot = slot
  endexists;
end;

-- CHANNELS

procedure SendWrite(write: HostWrite);
begin
  assert channelCount < CHANNEL_DEPTH "write channel overflow";
  channel[channelCount] := write;
  channelCount := channelCount + 1;
end;

procedure PopWrite();
begin
  for i: ChannelSlot do
    if i + 1 < channelCount then
      channel[i] := channel[i + 1];
    endif;
  endfor;
  channelCount := channelCount - 1;
  undefine channel[channelCount];
end;

procedure SendDoorbell(write: DoorbellWrite);
begin
  assert doorbellCount < DOORBELL_DEPTH "doorbell overflow";
  doorbell[doorbellCount] := write;
  doorbellCount := doorbellCount + 1;
end;

procedure PopDoorbell();
begin
  for i: DoorbellSlot do
    if i + 1 < doorbellCount then
      doorbell[i] := doorbell[i + 1];
    endif;
  endfor;
  doorbellCount := doorbellCount - 1;
  undefine doorbell[doorbellCount];
end;

startstate
begin
  for q: SqId do
    for i: SqIndex do
      undefine sqMemory[q][i];
      sqFresh[q][i] := false;
    endfor;
    for c: Cid do
      hostCommand[q][c] := CMD_IDLE;
      dataBypass[q][c] := false;
      irqBypass[q][c] := 0;
      irqOwed[q][c] := 0;
    endfor;
    hostTail[q] := 0;
    hostSqHead[q] := 0;
    sqTail[q] := 0;
    fetchHead[q] := 0;
    deliveredHead[q] := 0;
  endfor;

  -- host clears the CQ, controller starts with phase 1
  for i: CqIndex do
    undefine cqMemory[i];
    cqMemory[i].phase := false;
    cqHostOwned[i] := false;
  endfor;
  hostCqHead := 0;
  hostPhase := true;
  cqHead := 0;
  cqTail := 0;
  cqPhase := true;

  for k: ContextId do
    undefine context[k];
    context[k].state := CTX_FREE;
  endfor;
  undefine channel;
  channelCount := 0;
  undefine doorbell;
  doorbellCount := 0;
end;

-- HOST

-- The host rings the tail after each SQE and the CQ head after each CQE to keep the state space small.
ruleset q: SqId; c: Cid do
  rule "host submits command"
    hostCommand[q][c] = CMD_IDLE & SqNext(hostTail[q]) != hostSqHead[q] & doorbellCount < DOORBELL_DEPTH &
    forall lower: Cid do lower >= c | hostCommand[q][lower] != CMD_IDLE endforall
  ==>
  var write: DoorbellWrite;
  begin
    assert !sqFresh[q][hostTail[q]] "host overwrites an SQE the controller has not read";
    assert !ReadOutstanding(q, hostTail[q]) "host overwrites an SQE while it is read";
    sqMemory[q][hostTail[q]] := c;
    sqFresh[q][hostTail[q]] := true;
    hostCommand[q][c] := CMD_SUBMITTED;
    hostTail[q] := SqNext(hostTail[q]);

    undefine write;
    write.kind := DB_SQ_TAIL;
    write.sq := q;
    write.sqTail := hostTail[q];
    SendDoorbell(write);
  end;
end;

rule "host applies a write"
  channelCount > 0
==>
var write: HostWrite;
begin
  write := channel[0];
  PopWrite();
  switch write.kind
  case WR_DATA:
    assert hostCommand[write.sq][write.cid] = CMD_SUBMITTED "data for a command that is not outstanding";
    hostCommand[write.sq][write.cid] := CMD_DATA;

  case WR_CQE:
    assert !cqHostOwned[write.slot] "CQE lands on a slot the host owns";
    assert cqMemory[write.slot].phase != write.phase "CQE phase did not flip";
    assert hostCommand[write.sq][write.cid] != CMD_SUBMITTED "CQE visible before its data";
    assert hostCommand[write.sq][write.cid] = CMD_DATA "CQE for a command that is not outstanding";
    cqMemory[write.slot].phase := write.phase;
    cqMemory[write.slot].sq := write.sq;
    cqMemory[write.slot].cid := write.cid;
    cqMemory[write.slot].sqHead := write.sqHead;
    cqHostOwned[write.slot] := true;
    hostCommand[write.sq][write.cid] := CMD_CQE;
    irqOwed[write.sq][write.cid] := irqOwed[write.sq][write.cid] + 1;

  case WR_MSIX:
    assert irqOwed[write.sq][write.cid] > 0 "interrupt passed its CQE";
    irqOwed[write.sq][write.cid] := irqOwed[write.sq][write.cid] - 1;
  endswitch;
end;

ruleset q: SqId; c: Cid do
  rule "host takes bypassed data"
    dataBypass[q][c]
  ==>
  begin
    assert hostCommand[q][c] = CMD_SUBMITTED "data for a command that is not outstanding";
    hostCommand[q][c] := CMD_DATA;
    dataBypass[q][c] := false;
  end;
end;

ruleset q: SqId; c: Cid do
  rule "host takes bypassed interrupt"
    irqBypass[q][c] > 0
  ==>
  begin
    assert irqOwed[q][c] > 0 "interrupt passed its CQE";
    irqOwed[q][c] := irqOwed[q][c] - 1;
    irqBypass[q][c] := irqBypass[q][c] - 1;
  end;
end;

rule "host consumes CQE"
  cqMemory[hostCqHead].phase = hostPhase & doorbellCount < DOORBELL_DEPTH
==>
var entry: CqEntry;
var write: DoorbellWrite;
begin
  entry := cqMemory[hostCqHead];
  assert hostCommand[entry.sq][entry.cid] = CMD_CQE "host sees a CQE it did not expect";
  assert SqDistance(hostSqHead[entry.sq], entry.sqHead) <= SqDistance(hostSqHead[entry.sq], hostTail[entry.sq])
    "SQ head reported beyond the host tail";
  hostCommand[entry.sq][entry.cid] := CMD_IDLE;
  while hostSqHead[entry.sq] != entry.sqHead do
    assert !sqFresh[entry.sq][hostSqHead[entry.sq]] & !ReadOutstanding(entry.sq, hostSqHead[entry.sq])
      "SQ head reported past an SQE the controller has not read";
    hostSqHead[entry.sq] := SqNext(hostSqHead[entry.sq]);
  end;

  undefine cqMemory[hostCqHead];
  cqMemory[hostCqHead].phase := hostPhase;
  cqHostOwned[hostCqHead] := false;
  hostCqHead := CqNext(hostCqHead);
  if hostCqHead = 0 then
    hostPhase := !hostPhase;
  endif;

  undefine write;
  write.kind := DB_CQ_HEAD;
  write.cqHead := hostCqHead;
  SendDoorbell(write);
end;

-- CONTROLLER

rule "controller takes doorbell"
  doorbellCount > 0
==>
var write: DoorbellWrite;
begin
  write := doorbell[0];
  PopDoorbell();
  if write.kind = DB_SQ_TAIL then
    assert SqDistance(deliveredHead[write.sq], write.sqTail) >= SqDistance(deliveredHead[write.sq], sqTail[write.sq])
      "SQ tail doorbell passes the SQ head";
    sqTail[write.sq] := write.sqTail;
  else
    assert CqDistance(cqHead, write.cqHead) <= CqDistance(cqHead, cqTail)
      "CQ head doorbell beyond the written CQEs";
    cqHead := write.cqHead;
  endif;
end;

ruleset q: SqId; k: ContextId do
  rule "controller fetches"
    context[k].state = CTX_FREE & fetchHead[q] != sqTail[q]
  ==>
  begin
    context[k].state := CTX_READING;
    context[k].sq := q;
    context[k].slot := fetchHead[q];
    fetchHead[q] := SqNext(fetchHead[q]);
  end;
end;

ruleset k: ContextId do
  rule "SQE read returns"
    context[k].state = CTX_READING
  ==>
  begin
    assert sqFresh[context[k].sq][context[k].slot] "controller reads an SQE the host has not published";
    context[k].cid := sqMemory[context[k].sq][context[k].slot];
    sqFresh[context[k].sq][context[k].slot] := false;
    undefine sqMemory[context[k].sq][context[k].slot];
    context[k].state := CTX_LANDED;
  end;

  rule "controller delivers SQE"
    context[k].state = CTX_LANDED & context[k].slot = deliveredHead[context[k].sq]
  ==>
  begin
    deliveredHead[context[k].sq] := SqNext(deliveredHead[context[k].sq]);
    undefine context[k].slot;
    context[k].state := CTX_EXEC;
  end;

  rule "controller writes data"
    context[k].state = CTX_EXEC & (VARIANT = 3 | channelCount < CHANNEL_DEPTH)
  ==>
  var write: HostWrite;
  begin
    if VARIANT = 3 then
      dataBypass[context[k].sq][context[k].cid] := true;
    else
      undefine write;
      write.kind := WR_DATA;
      write.sq := context[k].sq;
      write.cid := context[k].cid;
      SendWrite(write);
    endif;
    context[k].state := CTX_DATA;
  end;

  rule "controller writes CQE"
    context[k].state = CTX_DATA & channelCount < CHANNEL_DEPTH & CqNext(cqTail) != cqHead
  ==>
  var write: HostWrite;
  begin
    write.kind := WR_CQE;
    write.sq := context[k].sq;
    write.cid := context[k].cid;
    write.slot := cqTail;
    write.phase := cqPhase;
    if VARIANT = 2 then
      write.sqHead := fetchHead[context[k].sq];
    else
      write.sqHead := deliveredHead[context[k].sq];
    endif;
    SendWrite(write);

    cqTail := CqNext(cqTail);
    if cqTail = 0 then
      cqPhase := !cqPhase;
    endif;
    context[k].state := CTX_CQE;
  end;

  rule "controller writes interrupt"
    context[k].state = CTX_CQE & (VARIANT = 1 | channelCount < CHANNEL_DEPTH)
  ==>
  var write: HostWrite;
  begin
    if VARIANT = 1 then
      irqBypass[context[k].sq][context[k].cid] := irqBypass[context[k].sq][context[k].cid] + 1;
    else
      undefine write;
      write.kind := WR_MSIX;
      write.sq := context[k].sq;
      write.cid := context[k].cid;
      SendWrite(write);
    endif;
    undefine context[k];
    context[k].state := CTX_FREE;
  end;
end;

-- PROPERTIES

invariant "fetch head within the written tail"
  forall q: SqId do
    SqDistance(deliveredHead[q], fetchHead[q]) <= SqDistance(deliveredHead[q], sqTail[q])
  endforall;

liveness "every command completes"
  forall q: SqId do forall c: Cid do hostCommand[q][c] = CMD_IDLE endforall endforall;

cover "CQ full with a completion waiting"
  CqNext(cqTail) = cqHead & exists k: ContextId do context[k].state = CTX_DATA endexists;

cover "both SQs wait on the full CQ"
  CqNext(cqTail) = cqHead &
  exists k: ContextId do exists j: ContextId do
    k != j & context[k].state = CTX_DATA & context[j].state = CTX_DATA & context[k].sq != context[j].sq
  endexists endexists;

cover "one SQ with a command running and the next being read"
  exists k: ContextId do exists j: ContextId do
    k != j & context[k].state = CTX_EXEC & context[j].state = CTX_READING & context[k].sq = context[j].sq &
    hostCommand[context[k].sq][context[k].cid] = CMD_SUBMITTED
  endexists endexists;
