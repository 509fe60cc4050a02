-- Queue context pipeline of unv_doorbell, unv_fetch and unv_cpl, one rule firing per clock cycle.

const
  VARIANT: 0;          -- 0 is the design, others remove one fix for a negative run
                       -- 1 no CQ slot forwarding, 2 no grant mask, 3 whole-row doorbell write, 4 no CQ credit check
  SQ_COUNT: 2;
  CQ_COUNT: 2;
  SQ_SIZE: 3;
  CQ0_SIZE: 2;         -- small CQ, where the credit check matters
  CQ1_SIZE: 3;         -- two completions in flight, where slot forwarding matters
  CQ_INDEX_LIMIT: 3;
  CONTEXT_COUNT: 2;

type
  SqId: 0..SQ_COUNT-1;
  CqId: 0..CQ_COUNT-1;
  SqIndex: 0..SQ_SIZE-1;
  CqIndex: 0..CQ_INDEX_LIMIT-1;
  ContextId: 0..CONTEXT_COUNT-1;
  ContextCount: 0..CONTEXT_COUNT;
  HostChoice: 0..SQ_COUNT+CQ_COUNT;     -- idle, SQ tail per SQ, CQ head per CQ
  EventChoice: 0..2*CONTEXT_COUNT+1;    -- idle, SQE read return per context, FTL completion per context, CQE write
  GrantChoice: 0..SQ_COUNT;             -- idle or SQ + 1

  SlotState: enum { SLOT_FREE, SLOT_PUBLISHED, SLOT_FETCHED };
  ContextState: enum { CTX_FREE, CTX_READING, CTX_LANDED, CTX_EXEC, CTX_SLOT, CTX_WAIT, CTX_CQE };

  Context: record
    state: ContextState;
    sq: SqId;
    slot: SqIndex;
    cqSlot: CqIndex;
    phase: boolean;
    sqHead: SqIndex;
  end;

  DoorbellCapture: record
    valid: boolean;
    isCq: boolean;
    sq: SqId;
    cq: CqId;
    sqTail: SqIndex;
    cqHead: CqIndex;
    fetchHead: SqIndex;   -- row read of VARIANT 3
  end;

  SlotStage: record
    valid: boolean;
    context: ContextId;
    cq: CqId;
    resumed: boolean;
    tail: CqIndex;
    phase: boolean;
    head: CqIndex;
  end;

  SlotForward: record
    valid: boolean;
    cq: CqId;
    tail: CqIndex;
    phase: boolean;
  end;

  Controller: record
    capture: DoorbellCapture;
    sqTail: array [SqId] of SqIndex;
    fetchHead: array [SqId] of SqIndex;
    deliveredHead: array [SqId] of SqIndex;
    nonEmpty: array [SqId] of boolean;
    mask: array [SqId] of boolean;
    cqHead: array [CqId] of CqIndex;
    cqTail: array [CqId] of CqIndex;
    cqPhase: array [CqId] of boolean;
    fetched: array [CqId] of ContextCount;   -- granted and no CQ slot yet
    context: array [ContextId] of Context;
    slotStage: SlotStage;
    forward: SlotForward;
    waitList: array [CqId] of array [ContextId] of ContextId;
    waitCount: array [CqId] of ContextCount;
    cqeQueue: array [ContextId] of ContextId;
    cqeCount: ContextCount;
  end;

  Host: record
    tail: array [SqId] of SqIndex;
    sqHead: array [SqId] of SqIndex;
    slot: array [SqId] of array [SqIndex] of SlotState;
    cqHead: array [CqId] of CqIndex;
    phase: array [CqId] of boolean;
    cqPhase: array [CqId] of array [CqIndex] of boolean;
    cqSq: array [CqId] of array [CqIndex] of SqId;
    cqSqHead: array [CqId] of array [CqIndex] of SqIndex;
    owned: array [CqId] of array [CqIndex] of boolean;   -- written and not yet released by the host
  end;

var
  dut: Controller;
  host: Host;

-- QUEUE GEOMETRY

function CqOf(sq: SqId): CqId;
begin
  return sq;
end;

function CqSize(cq: CqId): CqIndex;
begin
  if cq = 0 then
    return CQ0_SIZE - 1;
  endif;
  return CQ1_SIZE - 1;
end;

function SqNext(index: SqIndex): SqIndex;
begin
  return (index + 1) % SQ_SIZE;
end;

function CqNext(cq: CqId; index: CqIndex): CqIndex;
begin
  if index = CqSize(cq) then
    return 0;
  endif;
  return index + 1;
end;

-- free slots, one slot left empty
function CqFree(cq: CqId; head: CqIndex; tail: CqIndex): CqIndex;
begin
  return (head + CqSize(cq) - tail) % (CqSize(cq) + 1);
end;

-- CONTROL

function FreeContext(): ContextCount;
begin
  for k: ContextId do
    if dut.context[k].state = CTX_FREE then
      return k;
    endif;
  endfor;
  return CONTEXT_COUNT;
end;

function Eligible(q: SqId): boolean;
begin
  return dut.nonEmpty[q] & !dut.mask[q] & FreeContext() < CONTEXT_COUNT &
    (VARIANT = 4 | dut.fetched[CqOf(q)] < CqFree(CqOf(q), dut.cqHead[CqOf(q)], dut.cqTail[CqOf(q)]));
end;

-- a CQ with waiters and a free slot resumes its first waiter
function ResumeCq(): 0..CQ_COUNT;
begin
  for c: CqId do
    if dut.waitCount[c] > 0 & CqFree(c, dut.cqHead[c], dut.cqTail[c]) > 0 then
      return c;
    endif;
  endfor;
  return CQ_COUNT;
end;

function HostValid(choice: HostChoice): boolean;
begin
  if choice = 0 then
    return true;
  elsif choice <= SQ_COUNT then
    return SqNext(host.tail[choice - 1]) != host.sqHead[choice - 1];
  endif;
  return host.cqPhase[choice - SQ_COUNT - 1][host.cqHead[choice - SQ_COUNT - 1]] = host.phase[choice - SQ_COUNT - 1];
end;

function EventValid(choice: EventChoice): boolean;
begin
  if choice = 0 then
    return true;
  elsif choice <= CONTEXT_COUNT then
    return dut.context[choice - 1].state = CTX_READING;
  elsif choice <= 2 * CONTEXT_COUNT then
    return dut.context[choice - CONTEXT_COUNT - 1].state = CTX_EXEC & ResumeCq() = CQ_COUNT;
  endif;
  return dut.cqeCount > 0;
end;

function SqIdle(q: SqId): boolean;
begin
  return (forall i: SqIndex do host.slot[q][i] = SLOT_FREE endforall) &
    (forall k: ContextId do dut.context[k].state = CTX_FREE | dut.context[k].sq != q endforall);
end;

startstate
begin
  undefine dut;
  undefine host;
  dut.capture.valid := false;
  for q: SqId do
    dut.sqTail[q] := 0;
    dut.fetchHead[q] := 0;
    dut.deliveredHead[q] := 0;
    dut.nonEmpty[q] := false;
    dut.mask[q] := false;
    host.tail[q] := 0;
    host.sqHead[q] := 0;
    for i: SqIndex do
      host.slot[q][i] := SLOT_FREE;
    endfor;
  endfor;
  for c: CqId do
    dut.cqHead[c] := 0;
    dut.cqTail[c] := 0;
    dut.cqPhase[c] := true;
    dut.fetched[c] := 0;
    dut.waitCount[c] := 0;
    host.cqHead[c] := 0;
    host.phase[c] := true;
    for i: CqIndex do
      if i <= CqSize(c) then
        host.cqPhase[c][i] := false;
        host.owned[c][i] := false;
      endif;
    endfor;
  endfor;
  for k: ContextId do
    dut.context[k].state := CTX_FREE;
  endfor;
  dut.slotStage.valid := false;
  dut.forward.valid := false;
  dut.cqeCount := 0;
end;

-- CLOCK

-- The environment delivers at most one of an SQE read return, an FTL completion and a CQE write per cycle.
ruleset hostIn: HostChoice; eventIn: EventChoice; grantIn: GrantChoice do
  rule "cycle"
    HostValid(hostIn) & EventValid(eventIn) &
    (grantIn = 0 -> forall q: SqId do !Eligible(q) endforall) &
    (grantIn = 0 | Eligible(grantIn - 1))
  ==>
  var now: Controller;
  var q: SqId;
  var c: CqId;
  var k: ContextId;
  var tail: CqIndex;
  var phase: boolean;
  var resume: 0..CQ_COUNT;
  var readIn: 0..CONTEXT_COUNT;
  var ftlIn: 0..CONTEXT_COUNT;
  var writeIn: boolean;
  begin
    now := dut;
    readIn := 0;
    ftlIn := 0;
    if eventIn >= 1 & eventIn <= CONTEXT_COUNT then
      readIn := eventIn;
    elsif eventIn > CONTEXT_COUNT & eventIn <= 2 * CONTEXT_COUNT then
      ftlIn := eventIn - CONTEXT_COUNT;
    endif;
    writeIn := eventIn = 2 * CONTEXT_COUNT + 1;

    -- DOORBELL WRITE
    if now.capture.valid then
      if now.capture.isCq then
        dut.cqHead[now.capture.cq] := now.capture.cqHead;
      else
        dut.sqTail[now.capture.sq] := now.capture.sqTail;
        if VARIANT = 3 then
          dut.fetchHead[now.capture.sq] := now.capture.fetchHead;
        endif;
      endif;
    endif;

    -- HOST AND DOORBELL CAPTURE
    undefine dut.capture;
    dut.capture.valid := false;
    if hostIn >= 1 & hostIn <= SQ_COUNT then
      q := hostIn - 1;
      assert host.slot[q][host.tail[q]] = SLOT_FREE "host overwrites an SQE the controller has not read";
      host.slot[q][host.tail[q]] := SLOT_PUBLISHED;
      host.tail[q] := SqNext(host.tail[q]);
      dut.capture.valid := true;
      dut.capture.isCq := false;
      dut.capture.sq := q;
      dut.capture.sqTail := host.tail[q];
      if VARIANT = 3 then
        dut.capture.fetchHead := now.fetchHead[q];
      endif;
    elsif hostIn > SQ_COUNT then
      c := hostIn - SQ_COUNT - 1;
      q := host.cqSq[c][host.cqHead[c]];
      while host.sqHead[q] != host.cqSqHead[c][host.cqHead[c]] do
        assert host.slot[q][host.sqHead[q]] = SLOT_FREE "SQ head reported past an SQE not yet read";
        host.sqHead[q] := SqNext(host.sqHead[q]);
      end;
      host.owned[c][host.cqHead[c]] := false;
      undefine host.cqSq[c][host.cqHead[c]];
      undefine host.cqSqHead[c][host.cqHead[c]];
      host.cqHead[c] := CqNext(c, host.cqHead[c]);
      if host.cqHead[c] = 0 then
        host.phase[c] := !host.phase[c];
      endif;
      dut.capture.valid := true;
      dut.capture.isCq := true;
      dut.capture.cq := c;
      dut.capture.cqHead := host.cqHead[c];
    endif;

    -- NON-EMPTY AND ARBITER
    for i: SqId do
      dut.nonEmpty[i] := now.sqTail[i] != now.fetchHead[i];
      dut.mask[i] := VARIANT != 2 & grantIn = i + 1;
    endfor;
    if grantIn > 0 then
      q := grantIn - 1;
      k := FreeContext();
      assert host.slot[q][now.fetchHead[q]] = SLOT_PUBLISHED "SQ slot fetched past the written tail";
      host.slot[q][now.fetchHead[q]] := SLOT_FETCHED;
      dut.context[k].state := CTX_READING;
      dut.context[k].sq := q;
      dut.context[k].slot := now.fetchHead[q];
      dut.fetchHead[q] := SqNext(now.fetchHead[q]);
      dut.fetched[CqOf(q)] := dut.fetched[CqOf(q)] + 1;
    endif;

    -- FETCH RETURN AND IN-ORDER DELIVERY
    if readIn > 0 then
      dut.context[readIn - 1].state := CTX_LANDED;
    endif;
    for j: ContextId do
      if now.context[j].state = CTX_LANDED & now.context[j].slot = now.deliveredHead[now.context[j].sq] then
        host.slot[now.context[j].sq][now.context[j].slot] := SLOT_FREE;
        dut.deliveredHead[now.context[j].sq] := SqNext(now.deliveredHead[now.context[j].sq]);
        dut.context[j].state := CTX_EXEC;
        undefine dut.context[j].slot;
      endif;
    endfor;

    -- CQE WRITE
    if writeIn then
      k := now.cqeQueue[0];
      c := CqOf(now.context[k].sq);
      tail := now.context[k].cqSlot;
      assert !host.owned[c][tail] "CQE lands on a slot the host owns";
      assert host.cqPhase[c][tail] != now.context[k].phase "CQE phase did not flip";
      host.cqPhase[c][tail] := now.context[k].phase;
      host.cqSq[c][tail] := now.context[k].sq;
      host.cqSqHead[c][tail] := now.context[k].sqHead;
      host.owned[c][tail] := true;
      undefine dut.context[k];
      dut.context[k].state := CTX_FREE;
      for j: ContextId do
        if j + 1 < now.cqeCount then
          dut.cqeQueue[j] := now.cqeQueue[j + 1];
        endif;
      endfor;
      dut.cqeCount := now.cqeCount - 1;
      undefine dut.cqeQueue[dut.cqeCount];
    endif;

    -- CQ SLOT READ-MODIFY-WRITE
    dut.forward.valid := false;
    undefine dut.forward.cq;
    undefine dut.forward.tail;
    undefine dut.forward.phase;
    if now.slotStage.valid then
      k := now.slotStage.context;
      c := now.slotStage.cq;
      tail := now.slotStage.tail;
      phase := now.slotStage.phase;
      if VARIANT != 1 & now.forward.valid & now.forward.cq = c then
        tail := now.forward.tail;
        phase := now.forward.phase;
      endif;
      if CqFree(c, now.slotStage.head, tail) = 0 | (!now.slotStage.resumed & now.waitCount[c] > 0) then
        -- full, or behind earlier waiters
        if now.slotStage.resumed then
          for j: ContextId do
            if j + 1 < CONTEXT_COUNT & j + 1 <= dut.waitCount[c] then
              dut.waitList[c][CONTEXT_COUNT - 1 - j] := dut.waitList[c][CONTEXT_COUNT - 2 - j];
            endif;
          endfor;
          dut.waitList[c][0] := k;
        else
          dut.waitList[c][dut.waitCount[c]] := k;
        endif;
        dut.waitCount[c] := dut.waitCount[c] + 1;
        dut.context[k].state := CTX_WAIT;
      else
        dut.context[k].cqSlot := tail;
        dut.context[k].phase := phase;
        dut.context[k].sqHead := now.deliveredHead[now.context[k].sq];
        dut.context[k].state := CTX_CQE;
        dut.cqeQueue[dut.cqeCount] := k;
        dut.cqeCount := dut.cqeCount + 1;
        dut.fetched[c] := dut.fetched[c] - 1;
        if tail = CqSize(c) then
          phase := !phase;
        endif;
        tail := CqNext(c, tail);
        dut.cqTail[c] := tail;
        dut.cqPhase[c] := phase;
        dut.forward.valid := true;
        dut.forward.cq := c;
        dut.forward.tail := tail;
        dut.forward.phase := phase;
      endif;
    endif;

    -- COMPLETION ACCEPT OR RESUME
    undefine dut.slotStage;
    dut.slotStage.valid := false;
    resume := ResumeCq();
    if resume < CQ_COUNT then
      c := resume;
      k := now.waitList[c][0];
      for j: ContextId do
        if j + 1 < CONTEXT_COUNT then
          dut.waitList[c][j] := dut.waitList[c][j + 1];
        endif;
      endfor;
      dut.waitCount[c] := dut.waitCount[c] - 1;
      undefine dut.waitList[c][dut.waitCount[c]];
      dut.slotStage.resumed := true;
    elsif ftlIn > 0 then
      k := ftlIn - 1;
      c := CqOf(now.context[k].sq);
      dut.slotStage.resumed := false;
    endif;
    if resume < CQ_COUNT | ftlIn > 0 then
      dut.slotStage.valid := true;
      dut.slotStage.context := k;
      dut.slotStage.cq := c;
      dut.slotStage.tail := now.cqTail[c];
      dut.slotStage.phase := now.cqPhase[c];
      dut.slotStage.head := now.cqHead[c];
      dut.context[k].state := CTX_SLOT;
    endif;
  end;
end;

-- PROPERTIES

invariant "fetch head within the written tail"
  forall q: SqId do
    (dut.fetchHead[q] + SQ_SIZE - dut.deliveredHead[q]) % SQ_SIZE <= (dut.sqTail[q] + SQ_SIZE - dut.deliveredHead[q]) % SQ_SIZE
  endforall;

liveness "every published command completes"
  forall q: SqId do SqIdle(q) endforall;

cover "back-to-back completions to one CQ"
  dut.slotStage.valid & dut.forward.valid & dut.slotStage.cq = dut.forward.cq;

cover "tail doorbell captured in the cycle of a grant to that SQ"
  dut.capture.valid & !dut.capture.isCq & dut.mask[dut.capture.sq];

-- A waiting completion holds its context, so a full CQ that never waits holds no other CQ's resources.
invariant "no completion waits for a CQ slot"
  forall k: ContextId do dut.context[k].state != CTX_WAIT endforall;
