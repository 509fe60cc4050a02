-- CQ head doorbell path of unv_doorbell, capture, lookup, check and write, one rule firing per clock cycle.

const
  VARIANT: 0;          -- 0 is the design, others remove one fix for a negative run
                       -- 1 no CQ head forward, 2 forward to the check only, 3 forward to the lookup only
  CQ_COUNT: 2;
  CQ_SIZE: 3;          -- entries of each CQ

type
  CqId: 0..CQ_COUNT-1;
  CqIndex: 0..CQ_SIZE-1;
  HostChoice: 0..CQ_COUNT*CQ_SIZE;     -- idle, or a head value for a CQ
  TakeChoice: 0..CQ_COUNT;             -- idle, or a CQ whose next slot the controller takes

  Stage: record
    valid: boolean;
    cq: CqId;
    value: CqIndex;      -- head the doorbell writes
    head: CqIndex;       -- CQ head looked up
    tail: CqIndex;       -- CQ tail looked up
  end;

  Controller: record
    cqHead: array [CqId] of CqIndex;
    cqTail: array [CqId] of CqIndex;
    capture: Stage;
    look: Stage;
    update: Stage;
    updateToLook: boolean;    -- the head in the write stage belongs to the doorbell in lookup
    updateToCheck: boolean;   -- or to the one in the checks
    accepted: array [CqId] of CqIndex;   -- head of the newest doorbell that passed its check
  end;

var
  dut: Controller;

function CqNext(index: CqIndex): CqIndex;
begin
  return (index + 1) % CQ_SIZE;
end;

-- the new head lies in the circular range from the old head to the tail
function HeadInRange(value: CqIndex; head: CqIndex; tail: CqIndex): boolean;
begin
  if tail >= head then
    return value >= head & value <= tail;
  endif;
  return value >= head | value <= tail;
end;

function ForwardToLook(): boolean;
begin
  return VARIANT = 0 | VARIANT = 3;
end;

function ForwardToCheck(): boolean;
begin
  return VARIANT = 0 | VARIANT = 2;
end;

startstate
begin
  undefine dut;
  for c: CqId do
    dut.cqHead[c] := 0;
    dut.cqTail[c] := 0;
    dut.accepted[c] := 0;
  endfor;
  dut.capture.valid := false;
  dut.look.valid := false;
  dut.update.valid := false;
  dut.updateToLook := false;
  dut.updateToCheck := false;
end;

-- CLOCK

-- The host rings any head, valid or not, and the controller takes a slot of a CQ that its
-- written head leaves free.
ruleset hostIn: HostChoice; takeIn: TakeChoice do
  rule "cycle"
    takeIn = 0 | CqNext(dut.cqTail[takeIn - 1]) != dut.cqHead[takeIn - 1]
  ==>
  var now: Controller;
  var c: CqId;
  var head: CqIndex;
  var pass: boolean;
  begin
    now := dut;

    -- WRITE
    if now.update.valid then
      dut.cqHead[now.update.cq] := now.update.value;
    endif;

    -- CHECK
    undefine dut.update;
    dut.update.valid := false;
    dut.updateToLook := false;
    dut.updateToCheck := false;
    if now.look.valid then
      c := now.look.cq;
      head := now.look.head;
      if ForwardToCheck() & now.updateToCheck then
        head := now.update.value;
      endif;
      assert head = now.accepted[c] "CQ head doorbell checked against an old head";
      pass := HeadInRange(now.look.value, head, now.look.tail);
      if pass then
        dut.accepted[c] := now.look.value;
        dut.update.valid := true;
        dut.update.cq := c;
        dut.update.value := now.look.value;
        dut.updateToLook := hostIn > 0 & (hostIn - 1) / CQ_SIZE = c;
        dut.updateToCheck := now.capture.valid & now.capture.cq = c;
      endif;
    endif;

    -- LOOKUP
    undefine dut.look;
    dut.look.valid := false;
    if now.capture.valid then
      c := now.capture.cq;
      dut.look.valid := true;
      dut.look.cq := c;
      dut.look.value := now.capture.value;
      dut.look.head := now.cqHead[c];
      if ForwardToLook() & now.updateToLook then
        dut.look.head := now.update.value;
      endif;
      dut.look.tail := now.cqTail[c];
    endif;

    -- CAPTURE
    undefine dut.capture;
    dut.capture.valid := false;
    if hostIn > 0 then
      dut.capture.valid := true;
      dut.capture.cq := (hostIn - 1) / CQ_SIZE;
      dut.capture.value := (hostIn - 1) % CQ_SIZE;
    endif;

    -- SLOT TAKEN
    if takeIn > 0 then
      dut.cqTail[takeIn - 1] := CqNext(now.cqTail[takeIn - 1]);
    endif;
  end;
end;

-- PROPERTIES

-- An accepted head lies between the written head and the tail, so it never frees a slot that
-- has not been taken.
invariant "accepted CQ head within the taken slots"
  forall c: CqId do
    HeadInRange(dut.accepted[c], dut.cqHead[c], dut.cqTail[c])
  endforall;

cover "CQ head forwarded to the doorbell in its check"
  dut.look.valid & dut.updateToCheck;

cover "CQ head forwarded to the doorbell in its lookup"
  dut.capture.valid & dut.updateToLook;

cover "doorbell rejected right behind an accepted one"
  dut.update.valid & dut.look.valid & dut.look.cq = dut.update.cq &
  !HeadInRange(dut.look.value, dut.update.value, dut.look.tail);
