-- Retry queue and credit grants of one home slice across the four QoS classes

const
  REQ_COUNT: 4;
  TRK_COUNT: 2;
  QUEUE_MAX: 3;
  AGING_MAX: 2;

  -- Half the trackers, as 32 of 64 at full size
  GRANT_MAX: 1;

  -- Rules that a counterexample run can switch off
  AGED_BY_AGE: true;
  AGING_COUNTS_EVERY_CLASS: true;
  ACCEPT_NEEDS_ROOM_BEYOND_OWED: true;
  GRANTS_LIMITED: true;

type
  Req: scalarset(REQ_COUNT);
  Class: 0..3;
  Share: 0..1;
  Aging: 1..AGING_MAX;
  Age: 0..AGING_MAX;
  QueueIndex: 0..QUEUE_MAX - 1;
  QueueLength: 0..QUEUE_MAX;
  Passed: 0..AGING_MAX + 1;
  TrkCount: 0..TRK_COUNT;

  ReqState: enum { R_IDLE, R_RETRIED, R_GRANTED, R_ACTIVE };

  ReqRec: record
    state: ReqState;
    qos: Class;
  end;

  -- Passed counts the grants to younger retries while the entry's class had room
  QueueEntry: record
    req: Req;
    qos: Class;
    passed: Passed;
  end;

var
  share: array [Class] of Share;
  aging: Aging;
  req: array [Req] of ReqRec;
  queue: array [QueueIndex] of QueueEntry;
  queue_length: QueueLength;
  overflow: array [Req] of boolean;
  held: array [Class] of TrkCount;
  -- Counts stop at the largest QOS_AGING of the model, which decides as 255 would
  age: array [Class] of Age;
  -- Set by an acceptance that leaves room for fewer owed grants than before
  owed_tracker_taken: boolean;

-- Trackers and room

function HeldTotal(): 0..4 * TRK_COUNT;
var n: 0..4 * TRK_COUNT;
begin
  n := 0;
  for c: Class do n := n + held[c]; endfor;
  return n;
end;

function TrkFree(): boolean;
begin
  return HeldTotal() < TRK_COUNT;
end;

function PoolSize(): 1..TRK_COUNT + 4;
var sum: 0..4;
begin
  sum := 0;
  for c: Class do sum := sum + share[c]; endfor;
  if sum + 1 > TRK_COUNT then return 1; endif;
  return TRK_COUNT - sum;
end;

function PoolUsed(): 0..4 * TRK_COUNT;
var n: 0..4 * TRK_COUNT;
begin
  n := 0;
  for c: Class do
    if held[c] > share[c] then n := n + held[c] - share[c]; endif;
  endfor;
  return n;
end;

function BelowShare(c: Class): boolean;
begin
  return held[c] < share[c];
end;

function PoolFree(): 0..TRK_COUNT + 4;
begin
  if PoolUsed() >= PoolSize() then return 0; endif;
  return PoolSize() - PoolUsed();
end;

function HasRoom(c: Class): boolean;
begin
  return BelowShare(c) | PoolUsed() < PoolSize();
end;

function Queued(c: Class): boolean;
begin
  return exists i: QueueIndex do i < queue_length & queue[i].qos = c endexists;
end;

function Overflowed(c: Class): boolean;
begin
  return exists r: Req do overflow[r] & req[r].qos = c endexists;
end;

function Owed(c: Class): boolean;
begin
  return Queued(c) | Overflowed(c);
end;

function AnyOverflow(): boolean;
begin
  return exists r: Req do overflow[r] endexists;
end;

function OwedIn(c: Class): 0..REQ_COUNT;
var n: 0..REQ_COUNT;
begin
  n := 0;
  for i: QueueIndex do
    if i < queue_length then
      if queue[i].qos = c then n := n + 1; endif;
    endif;
  endfor;
  for r: Req do
    if overflow[r] & req[r].qos = c then n := n + 1; endif;
  endfor;
  return n;
end;

function OwedTotal(): 0..REQ_COUNT;
var n: 0..REQ_COUNT;
begin
  n := queue_length;
  for r: Req do
    if overflow[r] then n := n + 1; endif;
  endfor;
  return n;
end;

function ShareRoom(c: Class): 0..1;
begin
  if held[c] >= share[c] then return 0; endif;
  return share[c] - held[c];
end;

-- How many owed grants the share room and the pool room can still take
function OwedCovered(): 0..REQ_COUNT;
var covered: 0..REQ_COUNT;
var excess: 0..REQ_COUNT;
begin
  covered := 0;
  excess := 0;
  for c: Class do
    if OwedIn(c) <= ShareRoom(c) then
      covered := covered + OwedIn(c);
    else
      covered := covered + ShareRoom(c);
      excess := excess + OwedIn(c) - ShareRoom(c);
    endif;
  endfor;
  if excess <= PoolFree() then return covered + excess; endif;
  return covered + PoolFree();
end;

function Accepts(q: Class): boolean;
begin
  if !TrkFree() then return false; endif;
  if !ACCEPT_NEEDS_ROOM_BEYOND_OWED then return true; endif;
  return held[q] + OwedIn(q) < share[q] | PoolFree() > OwedTotal();
end;

function GrantsOut(): 0..REQ_COUNT;
var n: 0..REQ_COUNT;
begin
  n := 0;
  for r: Req do
    if req[r].state = R_GRANTED then n := n + 1; endif;
  endfor;
  return n;
end;

function GrantSlot(): boolean;
begin
  return TrkFree() & (GrantsOut() < GRANT_MAX | !GRANTS_LIMITED);
end;

function Aged(c: Class): boolean;
begin
  return age[c] >= aging;
end;

-- The queue entry that the grant order picks, or QUEUE_MAX when none qualifies
function QueuePick(): 0..QUEUE_MAX;
var best: 0..QUEUE_MAX;
begin
  best := QUEUE_MAX;

  -- Oldest retry of every aged class with room
  for i: QueueIndex do
    if best = QUEUE_MAX & i < queue_length then
      if HasRoom(queue[i].qos) & Aged(queue[i].qos) then best := i; endif;
    endif;
  endfor;

  -- Variant: the highest aged class instead
  if !AGED_BY_AGE & best != QUEUE_MAX then
    for i: QueueIndex do
      if i < queue_length then
        if HasRoom(queue[i].qos) & Aged(queue[i].qos) & queue[i].qos > queue[best].qos then
          best := i;
        endif;
      endif;
    endfor;
  endif;

  -- Otherwise the oldest retry of the highest class with room
  if best = QUEUE_MAX then
    for i: QueueIndex do
      if i < queue_length then
        if HasRoom(queue[i].qos) then
          if best = QUEUE_MAX then
            best := i;
          elsif queue[i].qos > queue[best].qos then
            best := i;
          endif;
        endif;
      endif;
    endfor;
  endif;
  return best;
end;

-- Bookkeeping of one grant to class g. The older queued retries whose class has room count
-- it as a pass, and every other class that is owed and has room ages.
procedure Grant(r: Req; g: Class; position: 0..QUEUE_MAX);
begin
  for i: QueueIndex do
    if i < position & i < queue_length then
      if HasRoom(queue[i].qos) & queue[i].passed <= AGING_MAX then
        queue[i].passed := queue[i].passed + 1;
      endif;
    endif;
  endfor;

  for c: Class do
    if c != g & Owed(c) & HasRoom(c) & age[c] < AGING_MAX
       & (AGING_COUNTS_EVERY_CLASS | c > g) then
      age[c] := age[c] + 1;
    endif;
  endfor;

  held[g] := held[g] + 1;
  req[r].state := R_GRANTED;
end;

-- A class owed nothing restarts its count
procedure RestartAges();
begin
  for c: Class do
    if !Owed(c) then age[c] := 0; endif;
  endfor;
end;

-- Start, with every setting of shares and QOS_AGING

ruleset s0: Share; s1: Share; s2: Share; s3: Share; a: Aging do
  startstate
  begin
    share[0] := s0;
    share[1] := s1;
    share[2] := s2;
    share[3] := s3;
    aging := a;
    for r: Req do
      undefine req[r];
      req[r].state := R_IDLE;
      overflow[r] := false;
    endfor;
    for i: QueueIndex do
      undefine queue[i];
    endfor;
    queue_length := 0;
    owed_tracker_taken := false;
    for c: Class do
      held[c] := 0;
      age[c] := 0;
    endfor;
  end;
endruleset;

-- Requests

ruleset r: Req; q: Class do
  rule "request arrives"
    req[r].state = R_IDLE
  ==>
  var covered: 0..REQ_COUNT;
  begin
    req[r].qos := q;
    if Accepts(q) then
      covered := OwedCovered();
      held[q] := held[q] + 1;
      req[r].state := R_ACTIVE;
      if OwedCovered() < covered then owed_tracker_taken := true; endif;
    else
      req[r].state := R_RETRIED;
      if queue_length < QUEUE_MAX & !AnyOverflow() then
        queue[queue_length].req := r;
        queue[queue_length].qos := q;
        queue[queue_length].passed := 0;
        queue_length := queue_length + 1;
      else
        overflow[r] := true;
      endif;
    endif;
  end;
endruleset;

ruleset r: Req do
  rule "granted request is resent and accepted"
    req[r].state = R_GRANTED
  ==>
  begin
    req[r].state := R_ACTIVE;
  end;

  rule "request completes and its tracker frees"
    req[r].state = R_ACTIVE
  ==>
  begin
    held[req[r].qos] := held[req[r].qos] - 1;
    undefine req[r];
    req[r].state := R_IDLE;
  end;
endruleset;

-- Grants

rule "queued retry granted"
  GrantSlot() & QueuePick() != QUEUE_MAX
==>
var p: QueueIndex;
var r: Req;
var g: Class;
begin
  p := QueuePick();
  r := queue[p].req;
  g := queue[p].qos;
  Grant(r, g, p);
  for i: QueueIndex do
    if i >= p & i + 1 < queue_length then queue[i] := queue[i + 1]; endif;
  endfor;
  queue_length := queue_length - 1;
  undefine queue[queue_length];
  RestartAges();
end;

-- Classes with room take turns in the overflow and go round robin by node within a class.
-- The model takes any requester of a class with room, because node order would break the
-- symmetry of the requesters.
ruleset r: Req do
  rule "overflow retry granted"
    GrantSlot() & QueuePick() = QUEUE_MAX & overflow[r] & HasRoom(req[r].qos)
  ==>
  begin
    overflow[r] := false;
    Grant(r, req[r].qos, queue_length);
    RestartAges();
  end;
endruleset;

-- Properties

invariant "a retry is passed by at most QOS_AGING younger ones"
  forall i: QueueIndex do
    i < queue_length -> queue[i].passed <= aging
  endforall;

invariant "every retried request is recorded once"
  forall r: Req do
    req[r].state = R_RETRIED ->
      (overflow[r] != (exists i: QueueIndex do i < queue_length & queue[i].req = r endexists))
  endforall;

invariant "trackers are never overcommitted"
  HeldTotal() <= TRK_COUNT;

invariant "no more grants are outstanding than the limit"
  GrantsOut() <= GRANT_MAX;

invariant "a new request never takes a tracker that an owed grant could use"
  !owed_tracker_taken;

-- A retry that is never granted shows as a deadlock once every requester waits, and rumur
-- checks that by itself

-- Reach checks, each an error when never hit
cover "a retry overflows"
  AnyOverflow();

cover "a grant waits for the limit"
  GrantsOut() = GRANT_MAX & TrkFree() & QueuePick() != QUEUE_MAX;

cover "a retry is passed QOS_AGING times at the largest setting"
  exists i: QueueIndex do
    i < queue_length & queue[i].passed = AGING_MAX & aging = AGING_MAX
  endexists;

