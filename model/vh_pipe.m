-- Directory pipeline of one home slice, cycle by cycle, on two small sets

const
  CORE_COUNT: 2;
  LINE_COUNT: 3;
  TRK_COUNT: 2;
  WQ_COUNT: 2;

  -- Rules that a counterexample run can switch off
  PIN_UNTIL_FREE: true;
  BI_CHECK_IN_P3: true;
  RAW_HOLD: true;
  WAW_HOLD: true;
  SET_INTERLOCK: true;
  P3_SEES_P4: true;
  HAND_ON_AFTER_EGRESS: true;

type
  Core: scalarset(CORE_COUNT);
  Line: 0..LINE_COUNT - 1;
  SetIndex: 0..1;
  Trk: 0..TRK_COUNT - 1;
  WqSlot: 0..WQ_COUNT - 1;
  Choice: 0..TRK_COUNT + 1;

  OpKind: enum { OPK_REQ, OPK_BIA };
  TrkState: enum { TS_FREE, TS_CHAIN, TS_READY, TS_PARKED, TS_PIPE, TS_SNOOP, TS_MEM, TS_ACK,
                    TS_EGRESS };
  SnoopKind: enum { SNP_NONE, SNP_TRK, SNP_ONCE, SNP_BI };
  BiState: enum { BI_FREE, BI_SNOOP, BI_ALLOC, BI_PIPE };

  StageReg: record
    valid: boolean;
    kind: OpKind;
    trk: Trk;
    line: Line;
    sf_valid: boolean;
    sf_line: Line;
    sf_owner: Core;
    llc_valid: boolean;
    llc_line: Line;
    sf_pinned: boolean;
  end;

  P4Reg: record
    valid: boolean;
    kind: OpKind;
    trk: Trk;
    line: Line;
    replay: boolean;
    park: boolean;
    sf_write: boolean;
    sf_clear: boolean;
    sf_owner: Core;
    bi_insert: boolean;
    bi_line: Line;
    bi_owner: Core;
    snoop: boolean;
    snoop_core: Core;
    llc_take: boolean;
    llc_write: boolean;
    wq_victim: boolean;
    wq_write: boolean;
    mem_read: boolean;
  end;

  TrkRec: record
    state: TrkState;
    io: boolean;
    read: boolean;
    core: Core;
    line: Line;
    second: boolean;
    pin_sf: boolean;
    handed: boolean;
    done: boolean;
    older: array [Trk] of boolean;
  end;

  CoreRec: record
    hold: array [Line] of boolean;
    fresh: array [Line] of boolean;
  end;

  RqRec: record
    pending: boolean;
    accepted: boolean;
    read: boolean;
    line: Line;
  end;

  SfWay: record
    valid: boolean;
    line: Line;
    owner: Core;
  end;

  -- Every LLC line in this model is dirty
  LlcWay: record
    valid: boolean;
    line: Line;
    fresh: boolean;
  end;

  CompDataMsg: record
    valid: boolean;
    fresh: boolean;
  end;

  BiRec: record
    state: BiState;
    line: Line;
    owner: Core;
    fresh: boolean;
  end;

  WqEntry: record
    valid: boolean;
    line: Line;
    fresh: boolean;
    behind: boolean;
  end;

  -- CompData built by the home waits here for DAT link credit, in order
  EgressEntry: record
    trk: Trk;
    fresh: boolean;
  end;

var
  core: array [Core] of CoreRec;
  rq: array [Core] of RqRec;
  io_rq: RqRec;
  trk: array [Trk] of TrkRec;
  sf: array [SetIndex] of SfWay;
  llc: array [SetIndex] of LlcWay;
  mem_fresh: array [Line] of boolean;
  wq: array [WqSlot] of WqEntry;
  bi: BiRec;
  p1: StageReg;
  p2: StageReg;
  p3: StageReg;
  p4: P4Reg;
  snoop: array [Core] of array [Line] of SnoopKind;
  comp_data: array [Core] of CompDataMsg;
  io_data: CompDataMsg;
  egress: array [Trk] of EgressEntry;
  egress_count: 0..TRK_COUNT;

-- Helpers

function SetOf(l: Line): SetIndex;
begin
  return l % 2;
end;

function TrkLive(t: Trk): boolean;
begin
  return trk[t].state != TS_FREE;
end;

function BiHolds(l: Line): boolean;
begin
  return bi.state != BI_FREE & bi.line = l;
end;

function SetBusy(s: SetIndex): boolean;
begin
  return (p1.valid & SetOf(p1.line) = s)
       | (p2.valid & SetOf(p2.line) = s)
       | (p3.valid & SetOf(p3.line) = s)
       | (p4.valid & SetOf(p4.line) = s);
end;

function PipeBusy(): boolean;
begin
  return p1.valid | p2.valid | p3.valid | p4.valid;
end;

function WqFull(): boolean;
begin
  return forall w: WqSlot do wq[w].valid endforall;
end;

function WqPending(l: Line): boolean;
begin
  return exists w: WqSlot do wq[w].valid & wq[w].line = l endexists;
end;

function SfPinned(t: Trk; is_bia: boolean; s: SetIndex): boolean;
begin
  return exists u: Trk do
           (is_bia | u != t) & TrkLive(u) & trk[u].pin_sf & SetOf(trk[u].line) = s
         endexists;
end;

function Eligible(ch: Choice): boolean;
begin
  if ch < TRK_COUNT then
    return trk[ch].state = TS_READY
         & (!SET_INTERLOCK | !SetBusy(SetOf(trk[ch].line)));
  elsif ch = TRK_COUNT then
    return bi.state = BI_ALLOC & (!SET_INTERLOCK | !SetBusy(SetOf(bi.line)));
  else
    -- A bubble only when nothing can issue
    return PipeBusy()
         & !(exists t: Trk do
               trk[t].state = TS_READY & (!SET_INTERLOCK | !SetBusy(SetOf(trk[t].line)))
             endexists)
         & !(bi.state = BI_ALLOC & (!SET_INTERLOCK | !SetBusy(SetOf(bi.line))));
  endif;
end;

-- A write makes every other copy of the line stale
procedure StaleLine(l: Line);
begin
  mem_fresh[l] := false;
  for w: WqSlot do
    if wq[w].valid & wq[w].line = l then wq[w].fresh := false; endif;
  endfor;
  for s: SetIndex do
    if llc[s].valid & llc[s].line = l then llc[s].fresh := false; endif;
  endfor;
  for c: Core do
    if core[c].hold[l] then core[c].fresh[l] := false; endif;
  endfor;
end;

procedure WqInsert(l: Line; fresh: boolean);
var placed: boolean;
begin
  placed := false;
  for w: WqSlot do
    if !placed & !wq[w].valid then
      wq[w].behind := WqPending(l);
      wq[w].valid := true;
      wq[w].line := l;
      wq[w].fresh := fresh;
      placed := true;
    endif;
  endfor;
  assert placed "write queue overflow";
end;

procedure MakeReady(t: Trk);
begin
  -- Early form of the check: at dispatch only
  if !BI_CHECK_IN_P3 & BiHolds(trk[t].line) then
    trk[t].state := TS_PARKED;
  else
    trk[t].state := TS_READY;
  endif;
end;

procedure WakeParked(l: Line);
begin
  for t: Trk do
    if trk[t].state = TS_PARKED & trk[t].line = l then trk[t].state := TS_READY; endif;
  endfor;
end;

procedure HandOn(t: Trk);
var l: Line;
begin
  l := trk[t].line;
  trk[t].handed := true;
  for u: Trk do
    if trk[u].state = TS_CHAIN & trk[u].line = l then MakeReady(u); endif;
  endfor;
end;

procedure FreeTrk(t: Trk);
begin
  if !trk[t].handed then HandOn(t); endif;
  undefine trk[t];
  trk[t].state := TS_FREE;
  for u: Trk do
    if TrkLive(u) then trk[u].older[t] := false; endif;
  endfor;
end;

-- A completion reaches the mesh after every earlier accepted request to its line
procedure Completes(t: Trk);
begin
  for u: Trk do
    if trk[t].older[u] & !trk[u].done then
      error "completion overtook an earlier request to the line";
    endif;
  endfor;
  trk[t].done := true;
end;

-- CompData forwarded by a snoopee reaches the requester directly
procedure SendCompData(r: Core; fresh: boolean);
var found: boolean;
begin
  assert !comp_data[r].valid "CompData slot in use";
  comp_data[r].valid := true;
  comp_data[r].fresh := fresh;
  found := false;
  for t: Trk do
    if TrkLive(t) & !trk[t].io & trk[t].core = r & !trk[t].done then
      found := true;
      Completes(t);
    endif;
  endfor;
  assert found "CompData for no tracker";
end;

procedure QueueCompData(t: Trk; fresh: boolean);
begin
  assert egress_count < TRK_COUNT "egress overflow";
  egress[egress_count].trk := t;
  egress[egress_count].fresh := fresh;
  egress_count := egress_count + 1;
end;

procedure ReadArrays(var reg: StageReg);
var s: SetIndex;
begin
  s := SetOf(reg.line);
  reg.sf_valid := sf[s].valid;
  if sf[s].valid then
    reg.sf_line := sf[s].line;
    reg.sf_owner := sf[s].owner;
  endif;
  reg.llc_valid := llc[s].valid;
  if llc[s].valid then reg.llc_line := llc[s].line; endif;
end;

-- P3 decision, made after this cycle's P4 write of the BI buffer and write queue

procedure Decide(var d: P4Reg; var reg: StageReg);
var l: Line;
var sf_hit: boolean;
var llc_hit: boolean;
var r: Core;
begin
  undefine d;
  d.valid := true;
  d.kind := reg.kind;
  if reg.kind = OPK_REQ then d.trk := reg.trk; endif;
  d.line := reg.line;
  d.replay := false;
  d.park := false;
  d.sf_write := false;
  d.sf_clear := false;
  d.bi_insert := false;
  d.snoop := false;
  d.llc_take := false;
  d.llc_write := false;
  d.wq_victim := false;
  d.wq_write := false;
  d.mem_read := false;

  l := reg.line;
  sf_hit := reg.sf_valid & reg.sf_line = l;
  llc_hit := reg.llc_valid & reg.llc_line = l;

  if reg.kind = OPK_BIA then
    -- Dirty back-invalidation data goes into the LLC
    if llc_hit then
      d.llc_write := true;
    elsif reg.llc_valid & WqFull() then
      d.replay := true;
    else
      d.wq_victim := reg.llc_valid;
      d.llc_write := true;
    endif;
    return;
  endif;

  if BI_CHECK_IN_P3 & BiHolds(l) then
    d.replay := true;
    d.park := true;
    return;
  endif;

  if !trk[reg.trk].io then
    -- Unique read from a core
    r := trk[reg.trk].core;
    if sf_hit then
      assert reg.sf_owner != r "read from the listed owner";
      assert !llc_hit "LLC copy beside a core owner";
      d.snoop := true;
      d.snoop_core := reg.sf_owner;
      d.sf_write := true;
      d.sf_owner := r;
    else
      if reg.sf_valid then
        if reg.sf_pinned | bi.state != BI_FREE then
          d.replay := true;
          return;
        endif;
        d.bi_insert := true;
        d.bi_line := reg.sf_line;
        d.bi_owner := reg.sf_owner;
      endif;
      d.sf_write := true;
      d.sf_owner := r;
      if llc_hit then d.llc_take := true; else d.mem_read := true; endif;
    endif;

  elsif trk[reg.trk].read then
    -- ReadNoSnp: SnpOnce to an owner, else the LLC copy, else memory, and no state change
    if sf_hit then
      d.snoop := true;
      d.snoop_core := reg.sf_owner;
    elsif llc_hit then
      d.llc_take := true;
    else
      d.mem_read := true;
    endif;

  elsif !trk[reg.trk].second & sf_hit then
    -- Full I/O write: invalidate the owner first
    d.snoop := true;
    d.snoop_core := reg.sf_owner;

  else
    if llc_hit then
      d.llc_write := true;
    elsif WqFull() then
      d.replay := true;
      return;
    else
      d.wq_write := true;
    endif;
    d.sf_clear := sf_hit;
  endif;
end;

-- P4 writes

procedure Execute();
var t: Trk;
var l: Line;
var s: SetIndex;
begin
  l := p4.line;
  s := SetOf(l);

  if p4.kind = OPK_BIA then
    if p4.replay then
      bi.state := BI_ALLOC;
    else
      if p4.wq_victim then
        WqInsert(llc[s].line, llc[s].fresh);
      endif;
      llc[s].valid := true;
      llc[s].line := l;
      llc[s].fresh := bi.fresh;
      undefine bi;
      bi.state := BI_FREE;
      WakeParked(l);
    endif;
    return;
  endif;

  t := p4.trk;
  if p4.replay then
    if p4.park & BiHolds(l) then trk[t].state := TS_PARKED; else trk[t].state := TS_READY; endif;
    return;
  endif;

  -- Arrays
  if p4.bi_insert then
    assert bi.state = BI_FREE "BI buffer overflow";
    bi.state := BI_SNOOP;
    bi.line := p4.bi_line;
    bi.owner := p4.bi_owner;
    assert snoop[p4.bi_owner][p4.bi_line] = SNP_NONE "snoop slot in use";
    snoop[p4.bi_owner][p4.bi_line] := SNP_BI;
  endif;
  if p4.sf_write then
    sf[s].valid := true;
    sf[s].line := l;
    sf[s].owner := p4.sf_owner;
  endif;
  if p4.sf_clear then
    undefine sf[s];
    sf[s].valid := false;
  endif;
  trk[t].pin_sf := PIN_UNTIL_FREE & (p4.sf_write | p4.snoop);

  -- Launches
  if p4.snoop then
    assert snoop[p4.snoop_core][l] = SNP_NONE "snoop slot in use";
    if trk[t].io & trk[t].read then
      snoop[p4.snoop_core][l] := SNP_ONCE;
    else
      snoop[p4.snoop_core][l] := SNP_TRK;
    endif;
    trk[t].state := TS_SNOOP;
  elsif p4.llc_take then
    QueueCompData(t, llc[s].fresh);
    if trk[t].io & trk[t].read then
      -- The LLC keeps the line, and only the completion is left
      trk[t].state := TS_EGRESS;
      if !HAND_ON_AFTER_EGRESS then HandOn(t); endif;
    else
      undefine llc[s];
      llc[s].valid := false;
      trk[t].state := TS_ACK;
    endif;
  elsif p4.mem_read then
    trk[t].state := TS_MEM;
  else
    -- I/O write lands in the LLC or the write queue
    StaleLine(l);
    if p4.llc_write then
      llc[s].fresh := true;
    else
      WqInsert(l, true);
    endif;
    undefine io_rq;
    io_rq.pending := false;
    FreeTrk(t);
  endif;
end;

-- Start

startstate
begin
  for c: Core do
    for l: Line do
      core[c].hold[l] := false;
      undefine core[c].fresh[l];
      snoop[c][l] := SNP_NONE;
    endfor;
  endfor;
  for c: Core do
    undefine rq[c];
    rq[c].pending := false;
    undefine comp_data[c];
    comp_data[c].valid := false;
  endfor;
  undefine io_data;
  io_data.valid := false;
  for t: Trk do
    undefine egress[t];
  endfor;
  egress_count := 0;
  undefine io_rq;
  io_rq.pending := false;
  for t: Trk do
    undefine trk[t];
    trk[t].state := TS_FREE;
  endfor;
  for s: SetIndex do
    undefine sf[s];
    sf[s].valid := false;
    undefine llc[s];
    llc[s].valid := false;
  endfor;
  for l: Line do
    mem_fresh[l] := true;
  endfor;
  for w: WqSlot do
    undefine wq[w];
    wq[w].valid := false;
  endfor;
  undefine bi;
  bi.state := BI_FREE;
  undefine p1;
  p1.valid := false;
  undefine p2;
  p2.valid := false;
  undefine p3;
  p3.valid := false;
  undefine p4;
  p4.valid := false;
end;

-- Requesters

ruleset c: Core; l: Line do
  rule "core reads a line"
    !rq[c].pending & !core[c].hold[l]
  ==>
  begin
    rq[c].pending := true;
    rq[c].accepted := false;
    rq[c].read := true;
    rq[c].line := l;
  end;

  -- Only a store that changes some other copy is modelled
  rule "core stores to an owned line"
    core[c].hold[l]
    & (mem_fresh[l] | exists w: WqSlot do wq[w].valid & wq[w].line = l & wq[w].fresh endexists)
  ==>
  begin
    StaleLine(l);
    core[c].fresh[l] := true;
  end;
endruleset;

-- The I/O agent writes only the first line, which is enough to meet a victim write
rule "I/O agent writes a full line"
  !io_rq.pending
==>
begin
  io_rq.pending := true;
  io_rq.accepted := false;
  io_rq.read := false;
  io_rq.line := 0;
end;

rule "I/O agent reads a line"
  !io_rq.pending
==>
begin
  io_rq.pending := true;
  io_rq.accepted := false;
  io_rq.read := true;
  io_rq.line := 0;
end;

-- Tracker allocation, CAM and chain

procedure TakeRequest(t: Trk; l: Line);
begin
  trk[t].line := l;
  trk[t].second := false;
  trk[t].pin_sf := false;
  trk[t].handed := false;
  trk[t].done := false;
  for u: Trk do
    trk[t].older[u] := u != t & TrkLive(u) & trk[u].line = l;
  endfor;
  if exists u: Trk do u != t & TrkLive(u) & trk[u].line = l & !trk[u].handed endexists then
    trk[t].state := TS_CHAIN;
  else
    MakeReady(t);
  endif;
end;

ruleset c: Core; t: Trk do
  rule "tracker takes a core request"
    rq[c].pending & !rq[c].accepted & trk[t].state = TS_FREE
  ==>
  begin
    rq[c].accepted := true;
    trk[t].io := false;
    trk[t].read := true;
    trk[t].core := c;
    TakeRequest(t, rq[c].line);
  end;
endruleset;

ruleset t: Trk do
  rule "tracker takes the I/O request"
    io_rq.pending & !io_rq.accepted & trk[t].state = TS_FREE
  ==>
  begin
    io_rq.accepted := true;
    trk[t].io := true;
    trk[t].read := io_rq.read;
    TakeRequest(t, io_rq.line);
    -- A WriteNoSnp completes with the CompDBIDResp sent at allocation
    if !io_rq.read then trk[t].done := true; endif;
  end;
endruleset;

-- One clock of the pipeline with a P0 choice

ruleset ch: Choice do
  rule "pipeline clock"
    Eligible(ch)
  ==>
  var snap: StageReg;
  var pinned: boolean;
  var d: P4Reg;
  begin
    -- P1 read and P2 pin mask see the arrays before this cycle's P4 write
    if p1.valid then
      snap := p1;
      ReadArrays(snap);
    endif;
    if p2.valid then
      if p2.kind = OPK_BIA then
        pinned := SfPinned(0, true, SetOf(p2.line));
      else
        pinned := SfPinned(p2.trk, false, SetOf(p2.line));
      endif;
    endif;

    -- P3 counts the BI entry and write-queue slot that P4 takes in the same cycle
    if P3_SEES_P4 & p4.valid then Execute(); endif;
    if p3.valid then Decide(d, p3); endif;
    if !P3_SEES_P4 & p4.valid then Execute(); endif;
    if p3.valid then
      p4 := d;
    else
      undefine p4;
      p4.valid := false;
    endif;

    p3 := p2;
    if p3.valid then p3.sf_pinned := pinned; endif;
    if p1.valid then p2 := snap; else undefine p2; p2.valid := false; endif;

    -- P0 issue
    undefine p1;
    p1.valid := false;
    if ch < TRK_COUNT then
      p1.valid := true;
      p1.kind := OPK_REQ;
      p1.trk := ch;
      p1.line := trk[ch].line;
      trk[ch].state := TS_PIPE;
    elsif ch = TRK_COUNT then
      p1.valid := true;
      p1.kind := OPK_BIA;
      p1.line := bi.line;
      bi.state := BI_PIPE;
    endif;
  end;
endruleset;

-- Snoop and its response, taken as one step

ruleset c: Core; l: Line do
  rule "core answers a snoop"
    snoop[c][l] != SNP_NONE
  ==>
  var has_data: boolean;
  var fresh: boolean;
  var found: boolean;
  begin
    has_data := core[c].hold[l];
    if has_data then fresh := core[c].fresh[l]; endif;
    if snoop[c][l] != SNP_ONCE then
      core[c].hold[l] := false;
      undefine core[c].fresh[l];
    endif;

    if snoop[c][l] = SNP_BI then
      if bi.state != BI_SNOOP | bi.line != l | bi.owner != c then
        error "unexpected back-invalidation response";
      endif;
      if has_data then
        bi.fresh := fresh;
        bi.state := BI_ALLOC;
      else
        undefine bi;
        bi.state := BI_FREE;
        WakeParked(l);
      endif;
    else
      found := false;
      for t: Trk do
        if trk[t].state = TS_SNOOP & trk[t].line = l then
          found := true;
          if trk[t].io & trk[t].read then
            -- SnpOnce: the owner's data comes home and goes out to the I/O agent
            if has_data then
              QueueCompData(t, fresh);
              trk[t].state := TS_EGRESS;
              if !HAND_ON_AFTER_EGRESS then HandOn(t); endif;
            else
              trk[t].state := TS_MEM;
            endif;
          elsif trk[t].io then
            trk[t].second := true;
            trk[t].state := TS_READY;
          elsif has_data then
            SendCompData(trk[t].core, fresh);
            trk[t].state := TS_ACK;
          else
            -- Nothing to forward, so memory supplies the line
            trk[t].state := TS_MEM;
          endif;
        endif;
      endfor;
      if !found then error "snoop response with no tracker"; endif;
    endif;
    snoop[c][l] := SNP_NONE;
  end;
endruleset;

-- Memory

ruleset t: Trk do
  rule "memory returns read data"
    trk[t].state = TS_MEM & (!RAW_HOLD | !WqPending(trk[t].line))
  ==>
  begin
    QueueCompData(t, mem_fresh[trk[t].line]);
    if trk[t].io then
      trk[t].state := TS_EGRESS;
      if !HAND_ON_AFTER_EGRESS then HandOn(t); endif;
    else
      trk[t].state := TS_ACK;
    endif;
  end;
endruleset;

-- DAT egress sends the oldest CompData once the mesh returns a credit

rule "DAT egress sends a CompData"
  egress_count > 0
==>
var t: Trk;
var fresh: boolean;
begin
  t := egress[0].trk;
  fresh := egress[0].fresh;
  for i: Trk do
    if i + 1 < egress_count then egress[i] := egress[i + 1]; endif;
  endfor;
  egress_count := egress_count - 1;
  undefine egress[egress_count];

  Completes(t);
  if trk[t].io then
    assert !io_data.valid "I/O CompData slot in use";
    io_data.valid := true;
    io_data.fresh := fresh;
    -- No CompAck follows a ReadNoSnp, so the tracker frees once its completion has left
    FreeTrk(t);
  else
    assert !comp_data[trk[t].core].valid "CompData slot in use";
    comp_data[trk[t].core].valid := true;
    comp_data[trk[t].core].fresh := fresh;
  endif;
end;

rule "I/O agent takes CompData"
  io_data.valid
==>
begin
  assert io_data.fresh "ReadNoSnp returned a stale value";
  undefine io_data;
  io_data.valid := false;
  undefine io_rq;
  io_rq.pending := false;
end;

ruleset w: WqSlot do
  rule "memory completes a write"
    wq[w].valid & (!WAW_HOLD | !wq[w].behind)
  ==>
  var l: Line;
  begin
    l := wq[w].line;
    mem_fresh[l] := wq[w].fresh;
    undefine wq[w];
    wq[w].valid := false;
    for v: WqSlot do
      if wq[v].valid & wq[v].line = l then wq[v].behind := false; endif;
    endfor;
  end;
endruleset;

-- Completion at the core; its CompAck is taken in the same step

ruleset c: Core do
  rule "core takes CompData"
    comp_data[c].valid
  ==>
  var l: Line;
  var found: boolean;
  begin
    if !rq[c].pending | !rq[c].accepted then error "unexpected CompData"; endif;
    l := rq[c].line;
    assert comp_data[c].fresh "read returned a stale value";
    core[c].hold[l] := true;
    core[c].fresh[l] := comp_data[c].fresh;
    undefine comp_data[c];
    comp_data[c].valid := false;
    undefine rq[c];
    rq[c].pending := false;

    found := false;
    for t: Trk do
      if trk[t].state = TS_ACK & !trk[t].io & trk[t].core = c then
        found := true;
        FreeTrk(t);
      endif;
    endfor;
    if !found then error "CompAck with no tracker"; endif;
  end;
endruleset;

function Quiescent(): boolean;
begin
  return !PipeBusy() & bi.state = BI_FREE
       & (forall t: Trk do trk[t].state = TS_FREE endforall)
       & (forall w: WqSlot do !wq[w].valid endforall)
       & (forall c: Core do !rq[c].pending endforall)
       & !io_rq.pending & egress_count = 0 & !io_data.valid;
end;


-- Properties

invariant "single writer per line"
  forall l: Line do
    forall c: Core do
      forall d: Core do
        (core[c].hold[l] & core[d].hold[l]) -> c = d
      endforall
    endforall
  endforall;

invariant "every held copy is current"
  forall c: Core do
    forall l: Line do
      core[c].hold[l] -> core[c].fresh[l]
    endforall
  endforall;

invariant "snoop filter lists every copy"
  forall c: Core do
    forall l: Line do
      core[c].hold[l] ->
        ((sf[SetOf(l)].valid & sf[SetOf(l)].line = l & sf[SetOf(l)].owner = c)
         | (BiHolds(l) & bi.owner = c)
         | snoop[c][l] != SNP_NONE
         | exists t: Trk do TrkLive(t) & trk[t].line = l & !trk[t].io & trk[t].core = c endexists)
    endforall
  endforall;

invariant "LLC copy is current and alone"
  forall s: SetIndex do
    llc[s].valid ->
      (llc[s].fresh & forall c: Core do !core[c].hold[llc[s].line] endforall)
  endforall;

invariant "one tracker owns a line"
  forall t: Trk do
    forall u: Trk do
      (t != u & TrkLive(t) & TrkLive(u) & trk[t].line = trk[u].line
       & !trk[t].handed & !trk[u].handed)
        -> (trk[t].state = TS_CHAIN | trk[u].state = TS_CHAIN)
    endforall
  endforall;


-- Free-running requesters keep rumur's own deadlock check from firing, so a stuck
-- request is caught here: pending work needs some step that can still be taken.
function CanStep(): boolean;
begin
  return PipeBusy()
       | (exists t: Trk do trk[t].state = TS_READY endexists)
       | bi.state = BI_ALLOC
       | egress_count > 0
       | io_data.valid
       | (exists c: Core do
            comp_data[c].valid
            | (rq[c].pending & !rq[c].accepted & exists t: Trk do trk[t].state = TS_FREE endexists)
            | exists l: Line do snoop[c][l] != SNP_NONE endexists
          endexists)
       | (io_rq.pending & !io_rq.accepted & exists t: Trk do trk[t].state = TS_FREE endexists)
       | (exists t: Trk do
            trk[t].state = TS_MEM & (!RAW_HOLD | !WqPending(trk[t].line))
          endexists)
       | (exists w: WqSlot do wq[w].valid & (!WAW_HOLD | !wq[w].behind) endexists);
end;

invariant "no stuck request"
  Quiescent() | CanStep();
