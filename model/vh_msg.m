-- Message protocol of one home slice with three caches on one line

const
  CORE_COUNT: 3;
  COUNT_MAX: 1;

  -- Requests in flight at once; the third cache only holds and answers snoops
  PENDING_MAX: 2;

  -- The class queue holds one retry, so the second retry at once goes to overflow
  QUEUE_MAX: 1;
  OVERFLOW_MAX: 1;

  -- Protocol choices that a counterexample run can flip back
  INVAL_ON_ANY_LOSS: true;
  UNIQUE_GRANT_CLEARS_MONITORS: true;
  EXCL_STORE_NEVER_FORWARDS: true;
  BI_TIMEOUT_REINSTALLS: true;

  -- Reinstall as sharers when dirty data came home or was promised, or the LLC holds it dirty
  REINSTALL_SHARED_BESIDE_LLC: true;

  -- Reinstall names only the owner of the evicted entry; false takes any silent core
  REINSTALL_KEEPS_OWNER: true;

  -- A core made owner while a write of the line is queued is granted UD; false grants UC
  OWNER_DIRTY_BESIDE_WRITE: true;

  -- After a B error on its write, a CleanShared takes the line from the owner it left in UC;
  -- false completes at once and leaves that owner listed
  CLEAN_SHARED_RECALLS_OWNER: true;

  -- While the line is unconfirmed, an Upgrade or ExclStore from a listed core is served as
  -- ReadUnique; false takes a listed requester's copy on trust
  UNCONFIRMED_UPGRADE_AS_UNIQUE: true;

  -- A SnpResp, SnpData or WrData flit that comes after its timeout has acted still pays the
  -- sender's debt; false drops it as a stray and leaves the debt standing
  STRAY_PAYS_DEBT: true;

  -- A core other than the owner that answers I without wbpend in a back-invalidation data
  -- run is not put back; false puts it back as a sharer
  DATA_RUN_DROPS_SHARER: true;

  -- A wbpend answer that a back-invalidation data run takes counts for the core's crossing
  -- writeback; false counts only answers taken in the job
  DATA_RUN_COUNTS_WBPEND: true;

  -- A writeback whose WrData the timeout closes writes its poisoned line only for a
  -- WriteBackDirty while the SF names its writer as owner; false writes it whoever the writer is
  WRITEBACK_TIMEOUT_NEEDS_OWNER: true;

  -- A WriteBackClean's WrData can time out as a WriteBackDirty's does
  CLEAN_WRITEBACK_TIMES_OUT: true;

type
  Core: scalarset(CORE_COUNT);
  CacheState: enum { C_I, C_SC, C_UC, C_UD, C_SD };
  ReqOp: enum { OP_RS, OP_RU, OP_UPG, OP_EL, OP_ES, OP_WBD, OP_WBC, OP_EVICT, OP_CS };
  SfState: enum { SF_I, SF_S, SF_U, SF_O };
  SnpOp: enum { SNP_SHARED_FWD, SNP_UNIQUE_FWD, SNP_UNIQUE, SNP_MAKE_INVALID, SNP_CLEAN_INVALID,
                 SNP_CLEAN_SHARED };
  ErrField: enum { ERR_OK, ERR_EXOK, ERR_EXFAIL, ERR_DERR };
  RspOp: enum { RSP_COMP, RSP_COMP_DBID };
  UpRspOp: enum { UP_SNP_RESP, UP_COMP_ACK };
  UpDatOp: enum { DAT_SNP, DAT_WR };
  TrkPhase: enum { T_IDLE, T_WAIT, T_ACTIVE };
  TrkPath: enum { P_READ, P_UNIQUE_DATA, P_UNIQUE_COMP, P_FAIL, P_WB, P_CLEAN };
  -- CleanShared: owner snoop, memory write, B response, recall of a clean owner, done
  CleanStage: enum { CS_SNOOP, CS_WRITE, CS_WAIT_B, CS_RECALL, CS_DONE };
  Count: 0..COUNT_MAX;
  QueueIndex: 0..QUEUE_MAX - 1;
  QueueLength: 0..QUEUE_MAX;
  OverflowCount: 0..OVERFLOW_MAX;

  -- Messages, one slot per kind and core
  ReqMsg: record
    valid: boolean;
    op: ReqOp;
    credited: boolean;
  end;

  SnpMsg: record
    valid: boolean;
    op: SnpOp;
    bi: boolean;
    fwd: Core;
  end;

  RspMsg: record
    valid: boolean;
    op: RspOp;
    resp: CacheState;
    err: ErrField;
  end;

  CompDataMsg: record
    valid: boolean;
    resp: CacheState;
    err: ErrField;
    data: boolean;
  end;

  UpRspMsg: record
    valid: boolean;
    op: UpRspOp;
    resp: CacheState;
    fwd: boolean;
    dhome: boolean;
    pdirty: boolean;
    wbpend: boolean;
    bi: boolean;
  end;

  UpDatMsg: record
    valid: boolean;
    op: UpDatOp;
    data: boolean;
    pdirty: boolean;
    inval: boolean;
    bi: boolean;
  end;

  CacheRec: record
    st: CacheState;
    data: boolean;
    pending: boolean;
    op: ReqOp;
    retried: boolean;
    granted: boolean;
    wbinval: boolean;
    excl_ready: boolean;
    broken: boolean;
  end;

  TrkRec: record
    phase: TrkPhase;
    op: ReqOp;
    src: Core;
    path: TrkPath;
    target: array [Core] of boolean;
    waiting: array [Core] of boolean;
    data_wait: array [Core] of boolean;
    data_early: array [Core] of boolean;
    keep: array [Core] of boolean;
    forwarded: boolean;
    new_owner_valid: boolean;
    new_owner: Core;
    was_owner: boolean;
    granted_unique: boolean;
    buf_valid: boolean;
    buf_data: boolean;
    buf_dirty: boolean;
    responded: boolean;
    need_ack: boolean;
    acked: boolean;
    wr_wait: boolean;
    wr_got: boolean;
    wr_inval: boolean;
    wr_data: boolean;
    unlisted: boolean;
    -- WrData closed by the timeout, so the line is written poisoned
    wr_missing: boolean;
    -- A snoopee answered after the timeout and stays listed
    late: boolean;
    -- The lookup snooped every listed core but the requester
    covered: boolean;
    cs_stage: CleanStage;
    cs_data: boolean;
    cs_failed: boolean;
    cs_owner_valid: boolean;
    cs_owner: Core;
  end;

  BiRec: record
    busy: boolean;
    target: array [Core] of boolean;
    waiting: array [Core] of boolean;
    data_wait: array [Core] of boolean;
    data_early: array [Core] of boolean;
    buf_valid: boolean;
    buf_data: boolean;
    lost: array [Core] of boolean;
    -- Snoop still on its way when the timeout acts
    late: array [Core] of boolean;
    timed_out: boolean;
    -- Second timer run for the data of a silent owner whose snoop is late
    run: boolean;
    run_owner: Core;
    reinstall: array [Core] of boolean;
    owner_valid: boolean;
    owner: Core;
    owner_state: SfState;
  end;

var
  cache: array [Core] of CacheRec;

  req_ch: array [Core] of ReqMsg;
  snp_ch: array [Core] of SnpMsg;
  rsp_ch: array [Core] of RspMsg;
  retry_ch: array [Core] of boolean;
  grant_ch: array [Core] of boolean;
  dat_ch: array [Core] of CompDataMsg;
  up_rsp_ch: array [Core] of UpRspMsg;
  up_dat_ch: array [Core] of UpDatMsg;

  sf_state: SfState;
  sf_owner: Core;
  sf_list: array [Core] of boolean;
  sf_unconfirmed: boolean;
  llc_valid: boolean;
  llc_dirty: boolean;
  llc_data: boolean;
  mem_data: boolean;
  monitor: array [Core] of boolean;
  wbpend_count: array [Core] of Count;

  trk: TrkRec;
  reserved: boolean;
  reserved_for: Core;
  retry_queue: array [QueueIndex] of Core;
  retry_queue_length: QueueLength;
  retry_overflow: array [Core] of OverflowCount;
  bi: BiRec;
  -- Set by the first lost or late snoop, late tracker snoop answer or WrData timeout
  lost_once: boolean;

  -- Debts the home records at a timeout; a node's fence clock runs while it has one
  owe_rsp: array [Core] of boolean;
  owe_data: array [Core] of boolean;
  owe_wr: array [Core] of boolean;
  owe_bi_rsp: array [Core] of boolean;
  owe_bi_data: array [Core] of boolean;

  -- An LLC victim write that fails, from its eviction until the restore pass or a reader
  -- granted UC takes the failed line. Writes that succeed reach memory at once.
  wq_valid: boolean;
  wq_failed: boolean;
  wq_data: boolean;
  -- Set by the eviction whose write fails, once per run
  berr_once: boolean;

-- Data is tracked as current (true) or stale (false) rather than as a value

-- Helpers

function PendingCount(): 0..CORE_COUNT;
var n: 0..CORE_COUNT;
begin
  n := 0;
  for c: Core do
    if cache[c].pending then n := n + 1; endif;
  endfor;
  return n;
end;

procedure StaleAllBut(w: Core);
begin
  for c: Core do
    if c != w & !isundefined(cache[c].data) then cache[c].data := false; endif;
    if dat_ch[c].valid then dat_ch[c].data := false; endif;
    if up_dat_ch[c].valid then
      if !isundefined(up_dat_ch[c].data) then up_dat_ch[c].data := false; endif;
    endif;
  endfor;
  if llc_valid then llc_data := false; endif;
  mem_data := false;
  if trk.phase != T_IDLE then
    if !isundefined(trk.buf_data) then trk.buf_data := false; endif;
    if !isundefined(trk.wr_data) then trk.wr_data := false; endif;
    if !isundefined(trk.cs_data) then trk.cs_data := false; endif;
  endif;
  if bi.busy & bi.buf_valid then bi.buf_data := false; endif;
  if wq_valid then wq_data := false; endif;
end;

function IsDirty(s: CacheState): boolean;
begin
  return s = C_UD | s = C_SD;
end;

function IsUnique(s: CacheState): boolean;
begin
  return s = C_UC | s = C_UD;
end;

function HasOwner(): boolean;
begin
  return sf_state = SF_U | sf_state = SF_O;
end;

function AnyOverflow(): boolean;
begin
  return exists c: Core do retry_overflow[c] > 0 endexists;
end;

function AnyRetryWaiting(): boolean;
begin
  return retry_queue_length > 0 | AnyOverflow();
end;

function InRetryQueue(c: Core): boolean;
begin
  return exists i: QueueIndex do i < retry_queue_length & retry_queue[i] = c endexists;
end;

-- A retry joins the queue while it has room and nothing has overflowed, so the queue
-- drains before any overflow count is served
procedure RecordRetry(c: Core);
begin
  if retry_queue_length < QUEUE_MAX & !AnyOverflow() then
    retry_queue[retry_queue_length] := c;
    retry_queue_length := retry_queue_length + 1;
  else
    assert retry_overflow[c] < OVERFLOW_MAX "overflow count past the outstanding limit";
    retry_overflow[c] := retry_overflow[c] + 1;
  endif;
end;

procedure SendGrant(c: Core);
begin
  assert !grant_ch[c] "PCrdGrant slot already in use";
  grant_ch[c] := true;
  reserved := true;
  reserved_for := c;
end;

-- One request at a time once a snoop has been lost or a write that fails has been queued
function IssueRoom(): boolean;
begin
  if lost_once | berr_once then
    return PendingCount() = 0;
  endif;
  return PendingCount() < PENDING_MAX;
end;

-- Writebacks, evicts and the exclusive pair are issued only as the first of two requests.
-- A read that follows still crosses them, and the run stays under five minutes.
function IssueFirst(): boolean;
begin
  return PendingCount() = 0;
end;

function OthersListed(src: Core): boolean;
begin
  return exists c: Core do c != src & sf_list[c] endexists;
end;

function OnlyOther(src: Core; o: Core): boolean;
begin
  return forall c: Core do c = src | c = o | !sf_list[c] endforall;
end;

function TrkSnoopsDone(): boolean;
begin
  return forall c: Core do !trk.waiting[c] & !trk.data_wait[c] & !trk.data_early[c] endforall;
end;

function BiSnoopsDone(): boolean;
begin
  return forall c: Core do !bi.waiting[c] & !bi.data_wait[c] & !bi.data_early[c] endforall;
end;

-- The timer runs out only on snoops that were lost or are late
function BiCanTimeOut(): boolean;
begin
  return bi.busy & !bi.timed_out
       & (exists c: Core do bi.waiting[c] endexists)
       & (forall c: Core do bi.waiting[c] -> (bi.lost[c] | bi.late[c]) endforall);
end;

function BiRunning(): boolean;
begin
  return bi.busy & bi.run;
end;

-- The data run ends once the late owner has paid. An owner whose answer came with dhome
-- clear owes no data, so the run then fills nothing.
function BiRunCanEnd(): boolean;
begin
  return BiRunning() & !owe_bi_rsp[bi.run_owner] & !owe_bi_data[bi.run_owner];
end;

function BiReinstallWaiting(): boolean;
begin
  return bi.busy & !bi.run & exists c: Core do bi.reinstall[c] endexists;
end;

-- The tracker is not given out again while a node owes it a SnpResp, SnpData or WrData
function TrkOwed(): boolean;
begin
  return exists c: Core do owe_rsp[c] | owe_data[c] | owe_wr[c] endexists;
end;

-- With one generation in the model, the next back-invalidation and the next lookup wait
-- for the late answers of the last one. A core whose snoop was lost never pays, and its
-- debt is not recorded, because it would only hold a generation that the model never reuses.
function BiStrayDue(): boolean;
begin
  return exists c: Core do owe_bi_rsp[c] | owe_bi_data[c] endexists;
end;

function NeedsSharerChoice(): boolean;
begin
  return trk.phase = T_WAIT
       & (trk.op = OP_RS | trk.op = OP_EL)
       & sf_state = SF_S
       & !llc_valid
       & OthersListed(trk.src);
end;

function DirtySomewhere(): boolean;
begin
  if llc_valid & llc_dirty then return true; endif;
  if trk.phase = T_ACTIVE then
    if trk.buf_dirty | trk.was_owner then return true; endif;
    if trk.wr_got & trk.op = OP_WBD & !trk.wr_inval & !trk.unlisted then return true; endif;
    if trk.path = P_CLEAN then
      if trk.cs_stage = CS_WRITE then return true; endif;
    endif;
  endif;
  for c: Core do
    if IsDirty(cache[c].st) then return true; endif;
    if dat_ch[c].valid then
      if dat_ch[c].resp = C_UD then return true; endif;
    endif;
    if rsp_ch[c].valid then
      if rsp_ch[c].op = RSP_COMP & rsp_ch[c].resp = C_UD then return true; endif;
    endif;
    if up_dat_ch[c].valid then
      if up_dat_ch[c].op = DAT_SNP & up_dat_ch[c].pdirty then return true; endif;
      if up_dat_ch[c].op = DAT_WR & !up_dat_ch[c].inval then return true; endif;
    endif;
    if cache[c].pending then
      if cache[c].op = OP_WBD & !cache[c].wbinval then return true; endif;
    endif;
  endfor;
  if bi.busy & bi.buf_valid then return true; endif;
  if wq_valid then return true; endif;
  return false;
end;

function ExclBusy(): boolean;
begin
  for d: Core do
    if cache[d].excl_ready then return true; endif;
    if cache[d].pending then
      if cache[d].op = OP_EL then return true; endif;
    endif;
  endfor;
  return false;
end;

-- Memory reads wait for the B response of a queued write of the line. After an error
-- they get the failed line from the write queue, poisoned, which the model counts as
-- current, because a reader sees the poison.
function MemHeld(): boolean;
begin
  return wq_valid & !wq_failed;
end;

function RestoreCanRun(): boolean;
begin
  return wq_valid & wq_failed & trk.phase != T_ACTIVE & !bi.busy;
end;

function MemData(): boolean;
begin
  if wq_valid then return wq_data; endif;
  return mem_data;
end;

-- A reader granted UC takes the failed line dirty, and the restore is not needed
function MemUniqueState(): CacheState;
begin
  if wq_valid then return C_UD; endif;
  return C_UC;
end;

procedure MemUniqueTaken();
begin
  if wq_valid then
    wq_valid := false;
    wq_failed := false;
    undefine wq_data;
  endif;
end;

function OwnerWithoutMemory(): boolean;
begin
  return OWNER_DIRTY_BESIDE_WRITE & wq_valid;
end;

-- Sending

procedure SendTrkSnoop(c: Core; op: SnpOp);
begin
  assert !snp_ch[c].valid "snoop slot already in use";
  snp_ch[c].valid := true;
  snp_ch[c].op := op;
  snp_ch[c].bi := false;
  if op = SNP_SHARED_FWD | op = SNP_UNIQUE_FWD then
    snp_ch[c].fwd := trk.src;
  endif;
  trk.target[c] := true;
  trk.waiting[c] := true;
end;

procedure SendCompData(c: Core; resp: CacheState; err: ErrField; data: boolean);
begin
  assert !dat_ch[c].valid "data slot already in use";
  dat_ch[c].valid := true;
  dat_ch[c].resp := resp;
  dat_ch[c].err := err;
  dat_ch[c].data := data;
end;

procedure SendRsp(c: Core; op: RspOp; resp: CacheState; err: ErrField);
begin
  assert !rsp_ch[c].valid "response slot already in use";
  rsp_ch[c].valid := true;
  rsp_ch[c].op := op;
  rsp_ch[c].resp := resp;
  rsp_ch[c].err := err;
end;

procedure SendUpRsp(c: Core; resp: CacheState; fwd: boolean; dhome: boolean;
                    pdirty: boolean; wbpend: boolean; is_bi: boolean);
begin
  assert !up_rsp_ch[c].valid "upstream response slot already in use";
  up_rsp_ch[c].valid := true;
  up_rsp_ch[c].op := UP_SNP_RESP;
  up_rsp_ch[c].resp := resp;
  up_rsp_ch[c].fwd := fwd;
  up_rsp_ch[c].dhome := dhome;
  up_rsp_ch[c].pdirty := pdirty;
  up_rsp_ch[c].wbpend := wbpend;
  up_rsp_ch[c].bi := is_bi;
end;

procedure SendSnpData(c: Core; data: boolean; is_bi: boolean);
begin
  assert !up_dat_ch[c].valid "upstream data slot already in use";
  up_dat_ch[c].valid := true;
  up_dat_ch[c].op := DAT_SNP;
  up_dat_ch[c].data := data;
  up_dat_ch[c].pdirty := true;
  up_dat_ch[c].bi := is_bi;
end;

procedure ClearMonitors();
begin
  for c: Core do
    monitor[c] := false;
  endfor;
end;

procedure ClearOtherMonitors(src: Core);
begin
  for c: Core do
    if c != src then monitor[c] := false; endif;
  endfor;
end;

procedure FreeTracker();
begin
  undefine trk;
  trk.phase := T_IDLE;
end;

procedure StartTracker(c: Core; op: ReqOp);
begin
  assert !TrkOwed() "tracker given out while a node owes it";
  undefine trk;
  trk.phase := T_WAIT;
  trk.op := op;
  trk.src := c;
  for d: Core do
    trk.target[d] := false;
    trk.waiting[d] := false;
    trk.data_wait[d] := false;
    trk.data_early[d] := false;
    trk.keep[d] := false;
  endfor;
  trk.forwarded := false;
  trk.new_owner_valid := false;
  trk.was_owner := false;
  trk.granted_unique := false;
  trk.buf_valid := false;
  trk.buf_dirty := false;
  trk.responded := false;
  trk.need_ack := false;
  trk.acked := false;
  trk.wr_wait := false;
  trk.wr_got := false;
  trk.unlisted := false;
  trk.wr_missing := false;
  trk.late := false;
  trk.covered := false;
end;

procedure Resend(c: Core);
begin
  assert !req_ch[c].valid "request slot already in use";
  req_ch[c].valid := true;
  req_ch[c].op := cache[c].op;
  req_ch[c].credited := true;
  cache[c].retried := false;
  cache[c].granted := false;
end;

-- Home decisions

procedure UniqueLookup();
var src: Core;
begin
  src := trk.src;
  trk.path := P_UNIQUE_DATA;
  trk.need_ack := true;
  ClearMonitors();

  -- LLC copy moves into the line buffer and the way is dropped
  if llc_valid then
    trk.buf_valid := true;
    trk.buf_data := llc_data;
    trk.buf_dirty := llc_dirty | OwnerWithoutMemory();
    llc_valid := false;
    undefine llc_dirty;
    undefine llc_data;
  endif;

  -- A forwarded CompData cannot carry EXOK, so ExclStore takes the data home
  if HasOwner() & sf_owner != src & OnlyOther(src, sf_owner)
     & !(EXCL_STORE_NEVER_FORWARDS & trk.op = OP_ES) then
    SendTrkSnoop(sf_owner, SNP_UNIQUE_FWD);
  else
    for c: Core do
      if c != src & sf_list[c] then SendTrkSnoop(c, SNP_UNIQUE); endif;
    endfor;
    -- An upgrading owner of an unconfirmed line is snooped for its dirty copy
    if trk.op != OP_RU & HasOwner() then
      if sf_owner = src then SendTrkSnoop(src, SNP_UNIQUE); endif;
    endif;
  endif;
end;

procedure UpgradeLookup();
var src: Core;
begin
  src := trk.src;
  trk.path := P_UNIQUE_COMP;
  trk.need_ack := true;
  trk.was_owner := HasOwner() & sf_owner = src;
  ClearMonitors();

  -- The upgrader's copy matches an O owner's, so only the dirtiness has to pass
  trk.buf_dirty := sf_state = SF_O | OwnerWithoutMemory();
  if llc_valid then
    trk.buf_dirty := trk.buf_dirty | llc_dirty;
    llc_valid := false;
    undefine llc_dirty;
    undefine llc_data;
  endif;

  for c: Core do
    if c != src & sf_list[c] then SendTrkSnoop(c, SNP_MAKE_INVALID); endif;
  endfor;
end;

function RespondReadsMemory(): boolean;
begin
  switch trk.path
  case P_READ:
    return !trk.forwarded & !trk.buf_valid & !llc_valid;
  case P_UNIQUE_DATA:
    return !trk.forwarded & !trk.buf_valid;
  else
    return false;
  endswitch;
end;

function CleanStageIs(stage: CleanStage): boolean;
begin
  if trk.phase = T_ACTIVE then
    if trk.path = P_CLEAN then return trk.cs_stage = stage; endif;
  endif;
  return false;
end;

-- A CleanShared decides after its owner snoop and after the recall, and waits otherwise
function CleanWaits(): boolean;
begin
  if trk.path = P_CLEAN then
    return trk.cs_stage != CS_SNOOP & trk.cs_stage != CS_RECALL;
  endif;
  return false;
end;

function CanRespond(): boolean;
begin
  return trk.phase = T_ACTIVE & !trk.responded & TrkSnoopsDone()
       & !(MemHeld() & RespondReadsMemory()) & !CleanWaits();
end;

procedure CleanDone(err: ErrField);
begin
  trk.cs_stage := CS_DONE;
  trk.responded := true;
  SendRsp(trk.src, RSP_COMP, C_I, err);
end;

-- CleanShared commit, once after the owner snoop and again after a recall. The owner stays
-- listed, in U when it answered UC. Dirty data sent home for the owner snoop is written to
-- memory, and data that the recall brings home is newer than the failed write and goes into
-- the LLC dirty.
procedure CleanCommit();
var listed: boolean;
begin
  for c: Core do
    if trk.target[c] & !trk.keep[c] then sf_list[c] := false; endif;
  endfor;
  listed := exists c: Core do sf_list[c] endexists;
  if trk.cs_stage = CS_SNOOP & trk.cs_owner_valid then
    sf_state := SF_U;
    sf_owner := trk.cs_owner;
  elsif listed then
    sf_state := SF_S;
    undefine sf_owner;
  else
    sf_state := SF_I;
    undefine sf_owner;
  endif;

  if trk.buf_valid & trk.buf_dirty & trk.cs_stage = CS_RECALL then
    assert !llc_valid "recalled data while the LLC holds the line";
    llc_valid := true;
    llc_dirty := true;
    llc_data := trk.buf_data;
    trk.buf_dirty := false;
    CleanDone(ERR_DERR);
  elsif trk.buf_valid & trk.buf_dirty then
    trk.cs_data := trk.buf_data;
    trk.buf_dirty := false;
    trk.cs_stage := CS_WRITE;
  elsif trk.cs_failed then
    CleanDone(ERR_DERR);
  else
    CleanDone(ERR_OK);
  endif;
end;

procedure TryRespond();
var src: Core;
var data: boolean;
var err: ErrField;
var resp: CacheState;
begin
  if CanRespond() & trk.path = P_CLEAN then
    CleanCommit();
  elsif CanRespond() then
    src := trk.src;
    trk.responded := true;
    if trk.op = OP_ES then err := ERR_EXOK; else err := ERR_OK; endif;
    switch trk.path
    case P_READ:
      if !trk.forwarded then
        if trk.op = OP_EL then err := ERR_EXOK; endif;
        if trk.buf_valid then
          data := trk.buf_data;
        elsif llc_valid then
          data := llc_data;
        else
          data := MemData();
        endif;
        SendCompData(src, C_SC, err, data);
      endif;
    case P_UNIQUE_DATA:
      if !trk.forwarded then
        if trk.buf_valid then
          data := trk.buf_data;
          if trk.buf_dirty then resp := C_UD; else resp := C_UC; endif;
        else
          data := MemData();
          resp := MemUniqueState();
          MemUniqueTaken();
        endif;
        SendCompData(src, resp, err, data);
      endif;
    case P_UNIQUE_COMP:
      if trk.buf_dirty | trk.was_owner then resp := C_UD; else resp := C_UC; endif;
      SendRsp(src, RSP_COMP, resp, err);
    else
    endswitch;
  endif;
end;

function UpgradeDistrusted(): boolean;
begin
  return UNCONFIRMED_UPGRADE_AS_UNIQUE & sf_unconfirmed;
end;

procedure Lookup(choice: Core);
var src: Core;
var err: ErrField;
var from_sharer: boolean;
begin
  src := trk.src;
  from_sharer := NeedsSharerChoice();
  trk.phase := T_ACTIVE;

  switch trk.op
  case OP_RS, OP_EL:
    trk.path := P_READ;
    trk.need_ack := true;
    if trk.op = OP_EL then
      monitor[src] := true;
      err := ERR_EXOK;
    else
      err := ERR_OK;
    endif;
    if HasOwner() then
      assert sf_owner != src "read from the listed owner";
      SendTrkSnoop(sf_owner, SNP_SHARED_FWD);
    elsif from_sharer then
      SendTrkSnoop(choice, SNP_SHARED_FWD);
    elsif llc_valid then
      SendCompData(src, C_SC, err, llc_data);
      trk.responded := true;
    else
      SendCompData(src, MemUniqueState(), err, MemData());
      MemUniqueTaken();
      trk.responded := true;
      trk.granted_unique := true;
      if UNIQUE_GRANT_CLEARS_MONITORS then ClearOtherMonitors(src); endif;
    endif;

  case OP_RU:
    UniqueLookup();

  case OP_UPG:
    if sf_list[src] & !UpgradeDistrusted() then UpgradeLookup(); else UniqueLookup(); endif;

  case OP_ES:
    if !monitor[src] then
      trk.path := P_FAIL;
      trk.need_ack := true;
      trk.responded := true;
      SendRsp(src, RSP_COMP, C_I, ERR_EXFAIL);
    elsif sf_list[src] & !UpgradeDistrusted() then
      UpgradeLookup();
    else
      UniqueLookup();
    endif;

  case OP_CS:
    trk.path := P_CLEAN;
    trk.cs_failed := false;
    trk.cs_owner_valid := false;
    if HasOwner() then
      trk.cs_stage := CS_SNOOP;
      SendTrkSnoop(sf_owner, SNP_CLEAN_SHARED);
    elsif llc_valid & llc_dirty then
      trk.cs_data := llc_data;
      llc_dirty := false;
      trk.cs_stage := CS_WRITE;
    else
      CleanDone(ERR_OK);
    endif;

  case OP_WBD, OP_WBC, OP_EVICT:
    trk.path := P_WB;
    trk.responded := true;
    if !sf_list[src] then
      assert wbpend_count[src] > 0 "writeback from an unlisted core with no answered back-invalidation";
      trk.unlisted := true;
      wbpend_count[src] := wbpend_count[src] - 1;
    endif;
    if trk.op = OP_EVICT then
      SendRsp(src, RSP_COMP, C_I, ERR_OK);
    else
      trk.wr_wait := true;
      SendRsp(src, RSP_COMP_DBID, C_I, ERR_OK);
    endif;
  endswitch;

  -- CleanShared and a failed ExclStore leave the mark alone
  if trk.path != P_CLEAN & trk.path != P_FAIL then
    trk.covered := forall d: Core do d = src | !sf_list[d] | trk.target[d] endforall;
  endif;

  TryRespond();
end;

procedure FinishRead();
var src: Core;
begin
  src := trk.src;
  for c: Core do
    if trk.target[c] & !trk.keep[c] then sf_list[c] := false; endif;
  endfor;
  sf_list[src] := true;
  if trk.new_owner_valid then
    sf_state := SF_O;
    sf_owner := trk.new_owner;
  elsif trk.granted_unique then
    sf_state := SF_U;
    sf_owner := src;
  else
    sf_state := SF_S;
    undefine sf_owner;
  endif;

  -- Dirty data sent home by a snoopee that kept no copy
  if trk.buf_valid & trk.buf_dirty then
    assert !llc_valid "dirty data home while the LLC holds the line";
    llc_valid := true;
    llc_dirty := true;
    llc_data := trk.buf_data;
  endif;
end;

procedure FinishUnique();
var src: Core;
begin
  src := trk.src;
  for c: Core do
    sf_list[c] := (c = src) | (trk.target[c] & trk.keep[c]);
  endfor;
  sf_state := SF_U;
  sf_owner := src;
end;

-- A copy that the slice still answers for: a unique or dirty core copy, the LLC's copy, or
-- memory while it is current. Clean copies beside a dirty owner do not count, because their
-- holders may drop them silently.
function GoodCopyLeft(): boolean;
begin
  if exists c: Core do IsUnique(cache[c].st) | IsDirty(cache[c].st) endexists then
    return true;
  endif;
  return llc_valid | MemData();
end;

procedure FinishWriteback();
var src: Core;
var writes: boolean;
begin
  src := trk.src;
  sf_list[src] := false;
  if HasOwner() then
    if sf_owner = src then
      undefine sf_owner;
      sf_state := SF_S;
    endif;
  endif;
  if !(exists c: Core do sf_list[c] endexists) then
    sf_state := SF_I;
    undefine sf_owner;
  endif;

  -- A clean writeback allocates only on a miss with no owner left
  writes := trk.op = OP_WBD | (trk.op = OP_WBC & !llc_valid & !HasOwner());
  if writes & !trk.unlisted & !trk.wr_inval then
    if trk.wr_missing then
      assert !GoodCopyLeft() "poison on a line whose good copy survives";
    endif;
    llc_valid := true;
    llc_dirty := trk.op = OP_WBD;
    llc_data := trk.wr_data;
  endif;
end;

-- Cache side of a snoop

procedure CacheSnoop(c: Core);
var op: SnpOp;
var is_bi: boolean;
var r: Core;
var st: CacheState;
var wb_data: boolean;
var wb_evict: boolean;
var fwd_resp: CacheState;
begin
  op := snp_ch[c].op;
  is_bi := snp_ch[c].bi;
  if op = SNP_SHARED_FWD | op = SNP_UNIQUE_FWD then r := snp_ch[c].fwd; endif;
  undefine snp_ch[c];
  snp_ch[c].valid := false;
  st := cache[c].st;
  wb_data := false;
  wb_evict := false;
  if cache[c].pending then
    wb_data := cache[c].op = OP_WBD | cache[c].op = OP_WBC;
    wb_evict := cache[c].op = OP_EVICT;
  endif;

  if wb_data & st != C_I then
    -- Writeback pending with the data still here: give it up and mark the writeback
    switch op
    case SNP_SHARED_FWD:
      SendCompData(r, C_SC, ERR_OK, cache[c].data);
      if IsDirty(st) then SendSnpData(c, cache[c].data, is_bi); endif;
      SendUpRsp(c, C_I, true, IsDirty(st), IsDirty(st), true, is_bi);
      cache[c].wbinval := true;
    case SNP_UNIQUE_FWD:
      if IsDirty(st) then fwd_resp := C_UD; else fwd_resp := C_UC; endif;
      SendCompData(r, fwd_resp, ERR_OK, cache[c].data);
      SendUpRsp(c, C_I, true, false, IsDirty(st), true, is_bi);
      cache[c].wbinval := true;
    case SNP_UNIQUE, SNP_CLEAN_INVALID, SNP_CLEAN_SHARED:
      if IsDirty(st) then SendSnpData(c, cache[c].data, is_bi); endif;
      SendUpRsp(c, C_I, false, IsDirty(st), IsDirty(st), true, is_bi);
      cache[c].wbinval := IsDirty(st) | INVAL_ON_ANY_LOSS;
    case SNP_MAKE_INVALID:
      SendUpRsp(c, C_I, false, false, false, true, is_bi);
      cache[c].wbinval := INVAL_ON_ANY_LOSS;
    endswitch;
    cache[c].st := C_I;
    if cache[c].wbinval then undefine cache[c].data; endif;

  elsif wb_data | wb_evict then
    -- Already gave the line up to an earlier snoop
    SendUpRsp(c, C_I, false, false, false, true, is_bi);

  elsif st = C_I then
    SendUpRsp(c, C_I, false, false, false, false, is_bi);

  else
    switch op
    case SNP_SHARED_FWD:
      SendCompData(r, C_SC, ERR_OK, cache[c].data);
      if IsDirty(st) then
        cache[c].st := C_SD;
      else
        cache[c].st := C_SC;
      endif;
      SendUpRsp(c, cache[c].st, true, false, false, false, is_bi);
    case SNP_UNIQUE_FWD:
      if IsDirty(st) then fwd_resp := C_UD; else fwd_resp := C_UC; endif;
      SendCompData(r, fwd_resp, ERR_OK, cache[c].data);
      SendUpRsp(c, C_I, true, false, IsDirty(st), false, is_bi);
      cache[c].st := C_I;
      undefine cache[c].data;
    case SNP_UNIQUE, SNP_CLEAN_INVALID:
      if IsDirty(st) then SendSnpData(c, cache[c].data, is_bi); endif;
      SendUpRsp(c, C_I, false, IsDirty(st), IsDirty(st), false, is_bi);
      cache[c].st := C_I;
      undefine cache[c].data;
    case SNP_MAKE_INVALID:
      SendUpRsp(c, C_I, false, false, false, false, is_bi);
      cache[c].st := C_I;
      undefine cache[c].data;
    case SNP_CLEAN_SHARED:
      if IsDirty(st) then SendSnpData(c, cache[c].data, is_bi); endif;
      if st = C_UD then
        cache[c].st := C_UC;
      elsif st = C_SD then
        cache[c].st := C_SC;
      endif;
      SendUpRsp(c, cache[c].st, false, IsDirty(st), IsDirty(st), false, is_bi);
    endswitch;
  endif;
end;

procedure Issue(c: Core; op: ReqOp);
begin
  assert !req_ch[c].valid "request slot already in use";
  assert IssueRoom() "too many requests in flight";
  cache[c].pending := true;
  cache[c].op := op;
  cache[c].retried := false;
  cache[c].granted := false;
  cache[c].wbinval := false;
  req_ch[c].valid := true;
  req_ch[c].op := op;
  req_ch[c].credited := false;
end;

procedure CompleteExclusive(c: Core);
begin
  undefine cache[c].broken;
  cache[c].excl_ready := false;
end;

procedure RequestDone(c: Core);
begin
  cache[c].pending := false;
  undefine cache[c].op;
  undefine cache[c].retried;
  undefine cache[c].granted;
  undefine cache[c].wbinval;
end;

procedure SendCompAck(c: Core);
begin
  assert !up_rsp_ch[c].valid "upstream response slot already in use";
  up_rsp_ch[c].valid := true;
  up_rsp_ch[c].op := UP_COMP_ACK;
end;

function MessageInFlight(): boolean;
begin
  return exists c: Core do
           req_ch[c].valid | snp_ch[c].valid | rsp_ch[c].valid | retry_ch[c] | grant_ch[c]
           | dat_ch[c].valid | up_rsp_ch[c].valid | up_dat_ch[c].valid
         endexists;
end;

function HomeCanStep(): boolean;
begin
  return (trk.phase = T_IDLE & !reserved & AnyRetryWaiting() & !TrkOwed())
       | (trk.phase = T_WAIT & !bi.busy & !BiStrayDue())
       | (trk.phase = T_ACTIVE & trk.responded & TrkSnoopsDone()
          & (!trk.need_ack | trk.acked) & (!trk.wr_wait | trk.wr_got))
       | (bi.busy & !bi.run & BiSnoopsDone() & !BiReinstallWaiting())
       | BiRunCanEnd()
       | BiCanTimeOut()
       | BiReinstallWaiting()
       | CanRespond()
       | MemHeld()
       | RestoreCanRun()
       | (CleanStageIs(CS_WRITE) & !MemHeld())
       | (CleanStageIs(CS_WAIT_B) & wq_failed);
end;

function Quiescent(): boolean;
begin
  return trk.phase = T_IDLE & !bi.busy & !reserved
       & forall c: Core do
           !cache[c].pending & !req_ch[c].valid & !snp_ch[c].valid & !rsp_ch[c].valid
           & !retry_ch[c] & !grant_ch[c] & !dat_ch[c].valid & !up_rsp_ch[c].valid
           & !up_dat_ch[c].valid
         endforall;
end;

-- Start

startstate
begin
  mem_data := true;
  for c: Core do
    undefine cache[c];
    cache[c].st := C_I;
    cache[c].pending := false;
    cache[c].excl_ready := false;
    undefine req_ch[c];
    req_ch[c].valid := false;
    undefine snp_ch[c];
    snp_ch[c].valid := false;
    undefine rsp_ch[c];
    rsp_ch[c].valid := false;
    retry_ch[c] := false;
    grant_ch[c] := false;
    undefine dat_ch[c];
    dat_ch[c].valid := false;
    undefine up_rsp_ch[c];
    up_rsp_ch[c].valid := false;
    undefine up_dat_ch[c];
    up_dat_ch[c].valid := false;
    sf_list[c] := false;
    monitor[c] := false;
    wbpend_count[c] := 0;
    retry_overflow[c] := 0;
    owe_rsp[c] := false;
    owe_data[c] := false;
    owe_wr[c] := false;
    owe_bi_rsp[c] := false;
    owe_bi_data[c] := false;
  endfor;
  for i: QueueIndex do
    undefine retry_queue[i];
  endfor;
  retry_queue_length := 0;
  sf_state := SF_I;
  sf_unconfirmed := false;
  undefine sf_owner;
  llc_valid := false;
  undefine llc_dirty;
  undefine llc_data;
  FreeTracker();
  reserved := false;
  undefine reserved_for;
  undefine bi;
  bi.busy := false;
  lost_once := false;
  wq_valid := false;
  wq_failed := false;
  undefine wq_data;
  berr_once := false;
end;

-- Cache rules

ruleset c: Core do

  rule "cache issues ReadShared"
    !cache[c].pending & IssueRoom() & cache[c].st = C_I & !req_ch[c].valid
  ==>
  begin
    Issue(c, OP_RS);
  end;

  rule "cache issues ReadUnique"
    !cache[c].pending & IssueRoom() & cache[c].st = C_I & !req_ch[c].valid
  ==>
  begin
    Issue(c, OP_RU);
  end;

  -- One exclusive pair at a time, racing ordinary stores
  rule "cache issues ExclLoad"
    !cache[c].pending & IssueFirst() & cache[c].st = C_I & !req_ch[c].valid
    & !ExclBusy()
  ==>
  begin
    Issue(c, OP_EL);
  end;

  rule "cache issues ExclStore"
    !cache[c].pending & IssueFirst() & cache[c].excl_ready
    & (cache[c].st = C_I | cache[c].st = C_SC) & !req_ch[c].valid
  ==>
  begin
    Issue(c, OP_ES);
  end;

  -- The model's requester of a CleanShared holds no copy, as an I/O agent would
  rule "cache issues CleanShared"
    !cache[c].pending & IssueFirst() & cache[c].st = C_I & !req_ch[c].valid
  ==>
  begin
    Issue(c, OP_CS);
  end;

  rule "cache issues Upgrade"
    !cache[c].pending & IssueRoom() & (cache[c].st = C_SC | cache[c].st = C_SD) & !req_ch[c].valid
  ==>
  begin
    Issue(c, OP_UPG);
  end;

  rule "cache issues WriteBackDirty"
    !cache[c].pending & IssueFirst() & IsDirty(cache[c].st) & !req_ch[c].valid
  ==>
  begin
    Issue(c, OP_WBD);
  end;

  rule "cache issues WriteBackClean"
    !cache[c].pending & IssueFirst()
    & (cache[c].st = C_UC | cache[c].st = C_SC) & !req_ch[c].valid
  ==>
  begin
    Issue(c, OP_WBC);
  end;

  rule "cache issues Evict"
    !cache[c].pending & IssueFirst() & (cache[c].st = C_SC | cache[c].st = C_UC) & !req_ch[c].valid
  ==>
  begin
    Issue(c, OP_EVICT);
    cache[c].st := C_I;
    undefine cache[c].data;
  end;

  -- One store per unique grant keeps the state space finite
  rule "cache stores"
    cache[c].st = C_UC & !cache[c].pending
  ==>
  begin
    cache[c].st := C_UD;
    StaleAllBut(c);
    cache[c].data := true;
    for d: Core do
      if d != c & cache[d].excl_ready then cache[d].broken := true; endif;
    endfor;
  end;

  rule "cache receives RetryAck"
    retry_ch[c]
  ==>
  begin
    retry_ch[c] := false;
    if !cache[c].pending then error "unexpected RetryAck"; endif;
    if cache[c].retried then error "second RetryAck"; endif;
    cache[c].retried := true;
    if cache[c].granted then Resend(c); endif;
  end;

  rule "cache receives PCrdGrant"
    grant_ch[c]
  ==>
  begin
    grant_ch[c] := false;
    if !cache[c].pending then error "unexpected PCrdGrant"; endif;
    if cache[c].granted then error "second PCrdGrant"; endif;
    cache[c].granted := true;
    if cache[c].retried then Resend(c); endif;
  end;

  rule "cache receives a snoop"
    snp_ch[c].valid & !(snp_ch[c].bi & bi.busy & !bi.timed_out & bi.late[c])
  ==>
  begin
    CacheSnoop(c);
  end;

  rule "cache receives CompData"
    dat_ch[c].valid
  ==>
  var resp: CacheState;
  var err: ErrField;
  var data: boolean;
  begin
    resp := dat_ch[c].resp;
    err := dat_ch[c].err;
    data := dat_ch[c].data;
    undefine dat_ch[c];
    dat_ch[c].valid := false;
    if !cache[c].pending then error "unexpected CompData"; endif;
    if cache[c].retried | cache[c].granted then error "CompData for a retried request"; endif;
    assert data "read returned a stale value";
    switch cache[c].op
    case OP_RS, OP_EL:
      if cache[c].st != C_I then error "CompData for a read while holding the line"; endif;
      -- UD comes only with the poisoned line of a failed write
      if resp = C_SD | resp = C_I then error "read granted a state it may not"; endif;
      if cache[c].op = OP_EL then
        cache[c].excl_ready := true;
        cache[c].broken := false;
      endif;
    case OP_RU, OP_UPG:
      if !IsUnique(resp) then error "unique request granted a shared state"; endif;
      if cache[c].st = C_SD & resp != C_UD then error "dirty upgrader granted a clean state"; endif;
    case OP_ES:
      if !IsUnique(resp) | err != ERR_EXOK then error "exclusive store data without EXOK"; endif;
      assert !cache[c].broken "exclusive store succeeded after another store";
      CompleteExclusive(c);
    else
      error "CompData for a writeback";
    endswitch;
    cache[c].st := resp;
    cache[c].data := data;
    RequestDone(c);
    SendCompAck(c);
  end;

  rule "cache receives Comp or CompDBIDResp"
    rsp_ch[c].valid
  ==>
  var op: RspOp;
  var resp: CacheState;
  var err: ErrField;
  begin
    op := rsp_ch[c].op;
    resp := rsp_ch[c].resp;
    err := rsp_ch[c].err;
    undefine rsp_ch[c];
    rsp_ch[c].valid := false;
    if !cache[c].pending then error "unexpected Comp"; endif;
    if cache[c].retried | cache[c].granted then error "Comp for a retried request"; endif;

    switch cache[c].op
    case OP_EVICT:
      if op != RSP_COMP then error "Evict answered with CompDBIDResp"; endif;
      RequestDone(c);

    case OP_CS:
      if op != RSP_COMP then error "CleanShared answered with CompDBIDResp"; endif;
      if err != ERR_OK & err != ERR_DERR then error "CleanShared Comp with an exclusive err"; endif;
      RequestDone(c);

    case OP_WBD, OP_WBC:
      if op != RSP_COMP_DBID then error "writeback answered with Comp"; endif;
      assert !up_dat_ch[c].valid "upstream data slot already in use";
      up_dat_ch[c].valid := true;
      up_dat_ch[c].op := DAT_WR;
      up_dat_ch[c].inval := cache[c].wbinval;
      if !cache[c].wbinval then up_dat_ch[c].data := cache[c].data; endif;
      up_dat_ch[c].bi := false;
      cache[c].st := C_I;
      undefine cache[c].data;
      RequestDone(c);

    case OP_UPG, OP_ES:
      if op != RSP_COMP then error "upgrade answered with CompDBIDResp"; endif;
      if cache[c].op = OP_ES & err = ERR_EXFAIL then
        CompleteExclusive(c);
      else
        if cache[c].st = C_I then error "Comp for an upgrade whose copy was lost"; endif;
        if !IsUnique(resp) then error "upgrade granted a shared state"; endif;
        if cache[c].st = C_SD & resp != C_UD then error "dirty upgrader granted a clean state"; endif;
        if cache[c].op = OP_ES then
          if err != ERR_EXOK then error "exclusive store Comp without EXOK"; endif;
          assert !cache[c].broken "exclusive store succeeded after another store";
          CompleteExclusive(c);
        endif;
        cache[c].st := resp;
      endif;
      RequestDone(c);
      SendCompAck(c);

    else
      error "Comp for a read";
    endswitch;
  end;

endruleset;

-- Home: request arbitration and credit grants

ruleset c: Core do

  rule "home receives a request"
    req_ch[c].valid
  ==>
  var op: ReqOp;
  var credited: boolean;
  begin
    op := req_ch[c].op;
    credited := req_ch[c].credited;
    undefine req_ch[c];
    req_ch[c].valid := false;
    if credited then
      if !reserved | reserved_for != c | trk.phase != T_IDLE then
        error "credited request without a held tracker";
      endif;
      reserved := false;
      undefine reserved_for;
      StartTracker(c, op);
    elsif trk.phase = T_IDLE & !reserved & !AnyRetryWaiting() & !TrkOwed() then
      StartTracker(c, op);
    else
      assert !retry_ch[c] "RetryAck slot already in use";
      retry_ch[c] := true;
      RecordRetry(c);
    endif;
  end;

  -- Overflow is granted round robin by node number. The model takes any requester with a
  -- count, because node order would break the symmetry of the caches.
  rule "home grants a credit from the overflow"
    trk.phase = T_IDLE & !reserved & !TrkOwed() & retry_queue_length = 0 & retry_overflow[c] > 0
  ==>
  begin
    retry_overflow[c] := retry_overflow[c] - 1;
    SendGrant(c);
  end;

endruleset;

rule "home grants a credit to the front of the retry queue"
  trk.phase = T_IDLE & !reserved & !TrkOwed() & retry_queue_length > 0
==>
var c: Core;
begin
  c := retry_queue[0];
  for i: QueueIndex do
    if i + 1 < retry_queue_length then retry_queue[i] := retry_queue[i + 1]; endif;
  endfor;
  retry_queue_length := retry_queue_length - 1;
  undefine retry_queue[retry_queue_length];
  SendGrant(c);
end;

-- Home: tracker

-- A read that would stream from memory waits for the B response of a queued write
function LookupHeld(): boolean;
begin
  return MemHeld() & (trk.op = OP_RS | trk.op = OP_EL) & !HasOwner() & !llc_valid;
end;

rule "tracker looks up the line"
  trk.phase = T_WAIT & !bi.busy & !BiStrayDue() & !NeedsSharerChoice() & !LookupHeld()
==>
begin
  Lookup(trk.src);
end;

ruleset x: Core do
  rule "tracker looks up the line and picks a sharer to forward"
    trk.phase = T_WAIT & !bi.busy & !BiStrayDue() & NeedsSharerChoice() & sf_list[x]
    & x != trk.src
  ==>
  begin
    Lookup(x);
  end;
endruleset;

ruleset c: Core do

  rule "home receives SnpResp or CompAck"
    up_rsp_ch[c].valid
  ==>
  var msg: UpRspMsg;
  begin
    msg := up_rsp_ch[c];
    undefine up_rsp_ch[c];
    up_rsp_ch[c].valid := false;

    if msg.op = UP_COMP_ACK then
      if trk.phase != T_ACTIVE then error "CompAck with no tracker"; endif;
      if trk.src != c | !trk.need_ack | trk.acked then error "unexpected CompAck"; endif;
      trk.acked := true;

    elsif msg.bi & (msg.fwd | msg.resp != C_I) then
      error "back-invalidation answered with a copy kept";

    elsif msg.bi & BiRunning() & bi.run_owner = c & owe_bi_rsp[c] then
      -- Taken in the data run: the owner is not put back, and its wbpend counts
      owe_bi_rsp[c] := false;
      bi.reinstall[c] := false;
      bi.owner_valid := false;
      undefine bi.owner;
      undefine bi.owner_state;
      if !msg.dhome then
        if bi.buf_valid then error "snoop data without dhome"; endif;
        owe_bi_data[c] := false;
      endif;
      if msg.wbpend & DATA_RUN_COUNTS_WBPEND then
        assert wbpend_count[c] < COUNT_MAX "writeback-pending count overflow";
        wbpend_count[c] := wbpend_count[c] + 1;
      endif;

    elsif msg.bi & !(bi.busy & bi.waiting[c]) then
      -- A stray, neither taken nor counted
      if !owe_bi_rsp[c] then error "stray back-invalidation SnpResp that pays no debt"; endif;
      if STRAY_PAYS_DEBT then owe_bi_rsp[c] := false; endif;
      if BiRunning() & !msg.wbpend & DATA_RUN_DROPS_SHARER then
        bi.reinstall[c] := false;
      endif;

    elsif msg.bi then
      bi.waiting[c] := false;
      -- An owner that answered gave the line up, and forgetting it merges states
      if bi.owner_valid then
        if bi.owner = c then
          bi.owner_valid := false;
          undefine bi.owner;
          undefine bi.owner_state;
        endif;
      endif;
      if msg.dhome then
        if bi.data_early[c] then bi.data_early[c] := false; else bi.data_wait[c] := true; endif;
      elsif bi.data_early[c] then
        error "snoop data without dhome";
      endif;
      if msg.wbpend then
        assert wbpend_count[c] < COUNT_MAX "writeback-pending count overflow";
        wbpend_count[c] := wbpend_count[c] + 1;
      endif;

    elsif !(trk.phase = T_ACTIVE & trk.waiting[c]) then
      if !owe_rsp[c] then error "stray SnpResp that pays no debt"; endif;
      if STRAY_PAYS_DEBT then owe_rsp[c] := false; endif;

    else
      trk.waiting[c] := false;
      if msg.dhome then
        if trk.data_early[c] then trk.data_early[c] := false; else trk.data_wait[c] := true; endif;
      elsif trk.data_early[c] then
        error "snoop data without dhome";
      endif;
      trk.keep[c] := msg.resp != C_I | msg.wbpend;
      if msg.fwd then trk.forwarded := true; endif;
      if msg.resp = C_SD then
        trk.new_owner_valid := true;
        trk.new_owner := c;
      endif;
      if trk.path = P_CLEAN & msg.resp = C_UC then
        trk.cs_owner_valid := true;
        trk.cs_owner := c;
      endif;
      TryRespond();
    endif;
  end;

  rule "home receives SnpData or WrData"
    up_dat_ch[c].valid
  ==>
  var msg: UpDatMsg;
  begin
    msg := up_dat_ch[c];
    undefine up_dat_ch[c];
    up_dat_ch[c].valid := false;

    if msg.op = DAT_WR & !(trk.phase = T_ACTIVE & trk.src = c & trk.wr_wait & !trk.wr_got) then
      if !owe_wr[c] then error "stray WrData that pays no debt"; endif;
      if STRAY_PAYS_DEBT then owe_wr[c] := false; endif;

    elsif msg.op = DAT_WR then
      trk.wr_got := true;
      trk.wr_inval := msg.inval;
      if !msg.inval then trk.wr_data := msg.data; endif;

    elsif msg.bi then
      if !bi.busy then error "snoop data for an idle back-invalidation entry"; endif;
      if bi.data_wait[c] then
        bi.data_wait[c] := false;
        owe_bi_data[c] := false;
      elsif BiRunning() & bi.run_owner = c & owe_bi_data[c] then
        owe_bi_data[c] := false;
      elsif bi.waiting[c] & !bi.data_early[c] then
        bi.data_early[c] := true;
      else
        error "unexpected snoop data for the back-invalidation entry";
      endif;
      bi.buf_valid := true;
      bi.buf_data := msg.data;

    elsif !(trk.phase = T_ACTIVE & (trk.data_wait[c] | trk.waiting[c] & !trk.data_early[c])) then
      if !owe_data[c] then error "stray snoop data that pays no debt"; endif;
      if STRAY_PAYS_DEBT then owe_data[c] := false; endif;

    else
      if trk.data_wait[c] then
        trk.data_wait[c] := false;
      elsif trk.waiting[c] & !trk.data_early[c] then
        trk.data_early[c] := true;
      else
        error "unexpected snoop data for the tracker";
      endif;
      trk.buf_valid := true;
      trk.buf_data := msg.data;
      trk.buf_dirty := trk.buf_dirty | msg.pdirty;
      TryRespond();
    endif;
  end;

endruleset;

-- A snoopee that gave its copy up answers after the tracker timeout, so it stays listed, owes
-- its SnpResp and pays with the stray. To keep the run under five minutes this happens once
-- per run, only to a core with an upgrade outstanding and only while no other snoop was lost.
ruleset c: Core do
  rule "tracker times out on a SnpResp"
    trk.phase = T_ACTIVE & trk.waiting[c] & !lost_once & cache[c].pending
    & (cache[c].op = OP_UPG | cache[c].op = OP_ES)
    & up_rsp_ch[c].valid & up_rsp_ch[c].op = UP_SNP_RESP
  ==>
  begin
    if !up_rsp_ch[c].bi & !up_rsp_ch[c].dhome & !up_rsp_ch[c].fwd & !up_rsp_ch[c].wbpend
       & up_rsp_ch[c].resp = C_I then
      lost_once := true;
      owe_rsp[c] := true;
      trk.waiting[c] := false;
      trk.keep[c] := true;
      trk.late := true;
      TryRespond();
    endif;
  end;
endruleset;

-- SnpData promised home and still on its way, once per run under the same limit. The
-- buffer is closed with every chunk poisoned, which a reader sees, so it counts as current.
ruleset c: Core do
  rule "tracker times out on SnpData"
    trk.phase = T_ACTIVE & trk.data_wait[c] & !lost_once & !berr_once
    & up_dat_ch[c].valid & up_dat_ch[c].op = DAT_SNP & !up_dat_ch[c].bi
  ==>
  begin
    lost_once := true;
    owe_data[c] := true;
    trk.data_wait[c] := false;
    trk.buf_valid := true;
    trk.buf_data := true;
    trk.buf_dirty := true;
    TryRespond();
  end;
endruleset;

-- WrData still to come, once per run under the same limit. The writer leaves the SF and
-- owes its beats either way. A writer that a snoop left in I sends its data marked inval,
-- and a clean writeback's data is in memory, so only a WriteBackDirty whose writer the SF
-- still names as owner may hold the only current copy, and only then is the line written,
-- with every chunk poisoned.
function WriteOwed(c: Core): boolean;
begin
  if up_dat_ch[c].valid then return up_dat_ch[c].op = DAT_WR; endif;
  -- Before its CompDBIDResp, only a writer that already holds no copy, because the model
  -- drops the writer's copy only when the CompDBIDResp arrives
  return rsp_ch[c].valid & cache[c].st = C_I;
end;

rule "tracker times out on WrData"
  trk.phase = T_ACTIVE & trk.path = P_WB & trk.wr_wait & !trk.wr_got
  & (trk.op = OP_WBD | CLEAN_WRITEBACK_TIMES_OUT)
  & !lost_once & !berr_once & WriteOwed(trk.src)
==>
begin
  lost_once := true;
  owe_wr[trk.src] := true;
  trk.wr_got := true;
  trk.wr_missing := true;
  trk.wr_inval := WRITEBACK_TIMEOUT_NEEDS_OWNER &
                  !(trk.op = OP_WBD & HasOwner() & sf_owner = trk.src);
  -- A poisoned line is seen by its reader, so it counts as current
  if !trk.wr_inval then trk.wr_data := true; endif;
end;

rule "tracker answers once memory is free"
  CanRespond()
==>
begin
  TryRespond();
end;

-- A write waits for the B response of a queued write of the line, and a newer write takes
-- over from a failed one
rule "CleanShared write reaches memory"
  CleanStageIs(CS_WRITE) & !MemHeld()
==>
begin
  mem_data := trk.cs_data;
  undefine trk.cs_data;
  if wq_valid then
    wq_valid := false;
    wq_failed := false;
    undefine wq_data;
  endif;
  if trk.cs_failed then CleanDone(ERR_DERR); else CleanDone(ERR_OK); endif;
end;

-- One write fails per run, as for the LLC victim below
rule "CleanShared write goes into a write that will fail"
  CleanStageIs(CS_WRITE) & !wq_valid & !berr_once & !lost_once
==>
begin
  berr_once := true;
  wq_valid := true;
  wq_failed := false;
  wq_data := trk.cs_data;
  undefine trk.cs_data;
  trk.cs_stage := CS_WAIT_B;
end;

-- The restore pass waits for the tracker, so the recall's answer decides it
rule "CleanShared sees the B error of its write"
  CleanStageIs(CS_WAIT_B) & wq_failed
==>
begin
  trk.cs_failed := true;
  if CLEAN_SHARED_RECALLS_OWNER & trk.cs_owner_valid then
    trk.cs_stage := CS_RECALL;
    SendTrkSnoop(trk.cs_owner, SNP_UNIQUE);
  else
    CleanDone(ERR_DERR);
  endif;
end;

rule "tracker finishes"
  trk.phase = T_ACTIVE & trk.responded & TrkSnoopsDone()
  & (!trk.need_ack | trk.acked) & (!trk.wr_wait | trk.wr_got)
==>
begin
  switch trk.path
  case P_READ:
    FinishRead();
  case P_UNIQUE_DATA, P_UNIQUE_COMP:
    FinishUnique();
  case P_WB:
    FinishWriteback();
  else
  endswitch;
  if sf_state = SF_I then
    sf_unconfirmed := false;
  elsif trk.late then
    sf_unconfirmed := true;
  elsif trk.covered then
    sf_unconfirmed := false;
  endif;
  FreeTracker();
end;

-- Home: snoop filter eviction and back-invalidation

-- The SF and the LLC evict only with at most one request in flight, to keep the run
-- under five minutes
rule "snoop filter evicts the line"
  sf_state != SF_I & !bi.busy & trk.phase != T_ACTIVE & PendingCount() <= 1
  & !TrkOwed() & !BiStrayDue()
==>
begin
  undefine bi;
  bi.busy := true;
  bi.buf_valid := false;
  bi.timed_out := false;
  bi.run := false;
  bi.owner_valid := HasOwner();
  if HasOwner() then
    bi.owner := sf_owner;
    bi.owner_state := sf_state;
  endif;
  for c: Core do
    bi.target[c] := sf_list[c];
    bi.waiting[c] := sf_list[c];
    bi.data_wait[c] := false;
    bi.data_early[c] := false;
    bi.lost[c] := false;
    bi.late[c] := false;
    bi.reinstall[c] := false;
    if sf_list[c] then
      assert !snp_ch[c].valid "snoop slot already in use";
      snp_ch[c].valid := true;
      snp_ch[c].op := SNP_CLEAN_INVALID;
      snp_ch[c].bi := true;
    endif;
    sf_list[c] := false;
  endfor;
  sf_state := SF_I;
  sf_unconfirmed := false;
  undefine sf_owner;
end;

function BiLossOpen(): boolean;
begin
  return !lost_once
       | (bi.busy & !bi.timed_out & exists d: Core do bi.lost[d] | bi.late[d] endexists);
end;

-- A core that never gets its snoop keeps its copy. To keep the run under five minutes,
-- snoops are lost or late from one back-invalidation per run, and only while no request is
-- in flight. Any of its snoops may be lost or late, so several cores can stay silent at once.
ruleset c: Core do
  rule "a back-invalidation snoop is lost"
    snp_ch[c].valid & snp_ch[c].bi & PendingCount() = 0 & !berr_once & BiLossOpen()
    & !bi.late[c]
  ==>
  begin
    lost_once := true;
    undefine snp_ch[c];
    snp_ch[c].valid := false;
    bi.lost[c] := true;
  end;

  -- The snoop reaches the core only after the timeout, under the same limits as a loss
  rule "a back-invalidation snoop is late"
    snp_ch[c].valid & snp_ch[c].bi & PendingCount() = 0 & !berr_once & BiLossOpen()
    & !bi.late[c]
  ==>
  begin
    lost_once := true;
    bi.late[c] := true;
  end;
endruleset;

-- A late core owes its SnpResp, and a late owner and a core that promised data owe the
-- data. A late owner gets a second timer run for its answer.
rule "back-invalidation entry times out"
  BiCanTimeOut()
==>
begin
  bi.timed_out := true;
  for c: Core do
    if bi.late[c] then owe_bi_rsp[c] := true; endif;
    if bi.data_wait[c] then owe_bi_data[c] := true; endif;
  endfor;
  if bi.owner_valid then
    if bi.late[bi.owner] then
      owe_bi_data[bi.owner] := true;
      bi.run := true;
      bi.run_owner := bi.owner;
    endif;
  endif;
  for c: Core do
    bi.reinstall[c] := bi.waiting[c] & BI_TIMEOUT_REINSTALLS;
    bi.waiting[c] := false;
  endfor;
end;

rule "back-invalidation data run ends"
  BiRunCanEnd()
==>
begin
  bi.run := false;
  undefine bi.run_owner;
end;

-- Reinstall pass: the entry asks for it itself, because requests to the line wait for
-- the entry
function ReinstallShared(): boolean;
begin
  return REINSTALL_SHARED_BESIDE_LLC
       & ((llc_valid & llc_dirty) | bi.buf_valid | exists d: Core do bi.data_wait[d] endexists);
end;

procedure ReinstallList();
begin
  assert sf_state = SF_I "reinstall while the snoop filter lists the line";
  for c: Core do
    if bi.reinstall[c] then
      sf_list[c] := true;
      bi.reinstall[c] := false;
    endif;
  endfor;
  sf_state := SF_S;
  sf_unconfirmed := true;
  undefine sf_owner;
end;

-- The evicted entry's owner keeps its place and state when it did not answer. Every
-- other silent core holds at most a clean shared copy.
rule "back-invalidation entry reinstalls the cores that did not answer"
  REINSTALL_KEEPS_OWNER & BiReinstallWaiting()
==>
var keep_owner: boolean;
begin
  keep_owner := false;
  if bi.owner_valid & !ReinstallShared() then
    keep_owner := bi.reinstall[bi.owner];
  endif;
  ReinstallList();
  if keep_owner then
    sf_state := bi.owner_state;
    sf_owner := bi.owner;
  endif;
  bi.owner_valid := false;
  undefine bi.owner;
  undefine bi.owner_state;
end;

-- Earlier rule, kept for a counterexample run: one silent core becomes the owner, in U
-- when alone and in O otherwise, whoever the evicted entry named
ruleset x: Core do
  rule "back-invalidation entry reinstalls with any silent core as owner"
    !REINSTALL_KEEPS_OWNER & BiReinstallWaiting() & bi.reinstall[x]
  ==>
  var count: 0..CORE_COUNT;
  var shared: boolean;
  begin
    count := 0;
    for c: Core do
      if bi.reinstall[c] then count := count + 1; endif;
    endfor;
    shared := ReinstallShared();
    ReinstallList();
    if !shared then
      sf_owner := x;
      if count = 1 then sf_state := SF_U; else sf_state := SF_O; endif;
    endif;
  end;
endruleset;

rule "back-invalidation entry retires"
  bi.busy & !bi.run & BiSnoopsDone() & !BiReinstallWaiting()
==>
begin
  -- Dirty data goes into the LLC through its own pipeline pass
  if bi.buf_valid then
    assert !llc_valid "back-invalidation data while the LLC holds the line";
    llc_valid := true;
    llc_dirty := true;
    llc_data := bi.buf_data;
  endif;
  undefine bi;
  bi.busy := false;
end;

-- A newer dirty victim would wait behind the failing write, so it is not evicted beside it
rule "LLC evicts the line"
  llc_valid & trk.phase != T_ACTIVE & !(llc_dirty & wq_valid) & PendingCount() <= 1
==>
begin
  if llc_dirty then mem_data := llc_data; endif;
  llc_valid := false;
  undefine llc_dirty;
  undefine llc_data;
end;

-- One victim write fails per run, evicted while no request is in flight, and only in a run
-- that loses no snoop
rule "LLC evicts the line into a write that will fail"
  llc_valid & llc_dirty & trk.phase = T_IDLE & PendingCount() = 0 & !berr_once & !lost_once
==>
begin
  berr_once := true;
  wq_valid := true;
  wq_failed := false;
  wq_data := llc_data;
  llc_valid := false;
  undefine llc_dirty;
  undefine llc_data;
end;

rule "memory answers the write with an error"
  MemHeld()
==>
begin
  wq_failed := true;
end;

-- The restore pass writes nothing when a newer write or a core owner came first
rule "restore pass puts the failed line back"
  RestoreCanRun()
==>
begin
  if !((llc_valid & llc_dirty) | HasOwner()) then
    llc_valid := true;
    llc_dirty := true;
    llc_data := wq_data;
  endif;
  wq_valid := false;
  wq_failed := false;
  undefine wq_data;
end;

-- Properties

invariant "single writer or many readers"
  forall c: Core do
    IsUnique(cache[c].st) ->
      forall d: Core do d = c | cache[d].st = C_I endforall
  endforall;

invariant "at most one dirty owner"
  forall c: Core do
    forall d: Core do
      (IsDirty(cache[c].st) & IsDirty(cache[d].st)) -> c = d
    endforall
  endforall;

invariant "every valid copy holds the latest value"
  forall c: Core do
    cache[c].st != C_I -> cache[c].data
  endforall;

invariant "snoop filter lists every copy"
  forall c: Core do
    cache[c].st != C_I ->
      (sf_list[c] | (bi.busy & bi.target[c]) | (trk.phase = T_ACTIVE & trk.src = c))
  endforall;

invariant "snoop filter owner matches a unique or dirty copy"
  forall c: Core do
    (IsUnique(cache[c].st) | cache[c].st = C_SD) ->
      ((HasOwner() & sf_owner = c) | (bi.busy & bi.target[c])
       | (trk.phase = T_ACTIVE & trk.src = c))
  endforall;

invariant "LLC copy is current"
  llc_valid -> llc_data;

invariant "no unique or dirty core copy beside an LLC copy"
  llc_valid -> forall c: Core do cache[c].st = C_I | cache[c].st = C_SC endforall;

invariant "memory is current when nothing is dirty"
  !DirtySomewhere() -> mem_data;

invariant "every retry owed is recorded once"
  forall c: Core do
    (InRetryQueue(c) -> retry_overflow[c] = 0)
    & ((cache[c].pending & (cache[c].retried | retry_ch[c]) & !cache[c].granted & !grant_ch[c])
       -> (InRetryQueue(c) | retry_overflow[c] > 0))
  endforall;

-- What each node still has to send, seen from the node

function TrkAnswerDue(c: Core): boolean;
begin
  if snp_ch[c].valid then
    if !snp_ch[c].bi then return true; endif;
  endif;
  if up_rsp_ch[c].valid then
    if up_rsp_ch[c].op = UP_SNP_RESP & !up_rsp_ch[c].bi then return true; endif;
  endif;
  return false;
end;

function TrkDataDue(c: Core): boolean;
begin
  if up_dat_ch[c].valid then
    if up_dat_ch[c].op = DAT_SNP & !up_dat_ch[c].bi then return true; endif;
  endif;
  return false;
end;

function WrDataDue(c: Core): boolean;
begin
  if rsp_ch[c].valid then
    if rsp_ch[c].op = RSP_COMP_DBID then return true; endif;
  endif;
  if up_dat_ch[c].valid then
    if up_dat_ch[c].op = DAT_WR then return true; endif;
  endif;
  return false;
end;

function BiAnswerDue(c: Core): boolean;
begin
  if snp_ch[c].valid then
    if snp_ch[c].bi then return true; endif;
  endif;
  if up_rsp_ch[c].valid then
    if up_rsp_ch[c].op = UP_SNP_RESP & up_rsp_ch[c].bi then return true; endif;
  endif;
  return false;
end;

-- A SnpResp with dhome clear on its way also settles the data
function BiDataDue(c: Core): boolean;
begin
  if BiAnswerDue(c) then return true; endif;
  if up_dat_ch[c].valid then
    if up_dat_ch[c].op = DAT_SNP & up_dat_ch[c].bi then return true; endif;
  endif;
  return false;
end;

-- The fence clock runs while the home holds a debt, so a debt that outlives its payment
-- would fence a node that owes nothing
invariant "no node is fenced while it owes nothing"
  forall c: Core do
    (owe_rsp[c] -> TrkAnswerDue(c)) & (owe_data[c] -> TrkDataDue(c))
    & (owe_wr[c] -> WrDataDue(c))
    & (owe_bi_rsp[c] -> BiAnswerDue(c)) & (owe_bi_data[c] -> BiDataDue(c))
  endforall;

-- A writeback, clean writeback or Evict not yet looked up from a core the SF does not list
function UnlistedWriteWaits(c: Core): boolean;
begin
  if !cache[c].pending | sf_list[c] | rsp_ch[c].valid then return false; endif;
  if cache[c].op != OP_WBD & cache[c].op != OP_WBC & cache[c].op != OP_EVICT then
    return false;
  endif;
  if bi.busy then
    if bi.target[c] then return false; endif;
  endif;
  if trk.phase = T_ACTIVE then
    if trk.src = c then return false; endif;
  endif;
  return true;
end;

invariant "every legal wbpend race is accepted"
  forall c: Core do
    UnlistedWriteWaits(c) -> wbpend_count[c] > 0
  endforall;

-- Free-running caches keep rumur's own deadlock check from firing, so a stuck
-- transaction is caught here: pending work needs a message or a home step.
invariant "no stuck transaction"
  Quiescent() | MessageInFlight() | HomeCanStep();
