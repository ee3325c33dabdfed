Verification plan
=================

The slice is checked at three levels. Protocol models under rumur check the message
protocol and the directory pipeline before and beside the RTL. Fourteen unit testbenches
cover the units, the hardest being the tracker, the snoop filter and the memory interface. The
top-level testbench drives ``vh_home`` through its ports only, with behavioral models of
every outside device, a transaction-level reference model and global checkers. Expected
values always come from a model, never from the design.

Top-level testbench
-------------------

The testbench is plain SystemVerilog (classes, mailboxes and modules) and is built once
by Verilator for every test; the test is chosen with ``+test=<name>`` and ``+seed=<n>``.
It contains:

- a mesh model with link credits, random credit-return delay and backpressure on every
  outbound channel;
- 32 MOESI private-cache models with real L2 state, random evictions (clean writeback,
  dirty writeback, Evict), random snoop-response delays, retry handling and a writeback
  buffer that answers crossing snoops with WriteBack-pending;
- 8 I/O agents for non-caching reads and writes and atomics;
- an AXI4 memory model with random latency, reordering across IDs, SLVERR and DECERR
  injection and poison kept per chunk;
- the reference monitor, which watches every port, checks every completion and snoop
  against the specification, models the tracker timeout and holds every request to the
  completion bound;
- a global memory-value checker (every value read is the latest value written in the
  order the slice established) and a single-writer checker over the cache models;
- a cycle watchdog in every test and a drain check at the end (credits returned, no AXI
  transfer outstanding, every request completed).

Tests are listed in ``dv/tests/list.txt`` with their seeds. ``make test`` runs all of them
and the unit tests and prints one summary line. A line may give several seeds (``1,5,9`` or
``1-50``), and the test then runs once per seed. The run of the first seed keeps the test's
name and the others are named ``test@seed``, which is also how ``--only`` and
``dv/tests/known_issues.txt`` name one seed.

Every flop and RAM word starts from a random value (``+verilator+rand+reset+2``), and the
top-level runs draw these values with the test's seed (``+verilator+seed+<n>``), so each seed
also starts from a different state. The unit tests keep Verilator's default seed.

The reset checks (quiet outputs, no link credit, PREADY low) apply from the second rising
clock edge of the power-up reset and from the first edge of any later reset. When the reset
synchronizer starts with its output low, the internal reset never falls in simulation, so the
flops behind it keep their random start values until the first edge, where silicon holds
them at reset from power-up.

Completion bound and tracker timeout
------------------------------------

The reference monitor holds every accepted request to the completion bound of the
specification. It takes the register values from the APB writes it sees, W from the longest
AXI write answer so far, and the request's place in its line's chain from the requests to
the line that are still open when the REQ flit arrives (less any of them that are retried
later). Time runs from the REQ flit to the request's last message, without the cycles in
which an outbound credit count is zero. A request that is still open past its bound fails
the test at once, with its source, txnid, opcode and address. Each step counts five outside
waits, as the specification does, so the recall of a CleanShared needs no allowance of its
own. At the end of a run the monitor prints ``BOUND`` lines with the longest completion,
the least margin to a bound, the longest memory write answer and the shortest atomic chain
step it saw.

The monitor also models the tracker timeout from the ports. For each request it follows
the waits it can see (the SnpResps of its snoops, SnpData promised home, WrData, an AXI
read of its line and the CompAck) and every answer, and keeps the earliest and the latest
cycle at which the tracker's count can have restarted. The count restarts at an answer and
also at a timeout. So once a timeout can have fired, the earliest restart moves only as
far as the earliest cycle at which it can have fired, (T - 1) x D + 1 cycles after the
earliest restart before it, even when the answer comes later (for example the memory read
of a partial write's fill, issued after the timeout closed its snoop job). The same holds
when the monitor itself closes the waits of a timeout, so a second timeout of one request
is held to its own limit.

No wait counts while a snoop of the tracker's job is still to be picked, so each snoop with
the tracker's htid also moves the latest restart to the cycle it is on the SNP port. The
ports show neither the start of a job nor its snoops still queued. A snoop queued in some
cycle is on the port within 76 later cycles in which the slice's SNP counter is nonzero,
and none is queued once the port has been idle with the counter nonzero the cycle before,
3 or more cycles after its job started. So when a request can still start a job (any
request but a writeback or Evict before its last message, and an I/O write after it), the
monitor takes its timeout as due only once one of the two has happened after the latest
firing.

Once the latest restart lies T x D + 16 cycles back with a wait still open, the slice must
have timed out, and the monitor closes the request as the specification says: a core that
never answered stays listed, missing WrData is written poisoned, a read whose data is lost
must get CompData of zeros with every poison bit set for each beat that memory had not
sent, and a missing CompAck releases the line. Every effect of a timeout that shows at the
ports must come no sooner than the earliest firing, or the test fails:

- the line moving on to a later request while a CompAck or writeback data is missing;
- CompData that leaves while the request's memory read is still open;
- an atomic's CompData that leaves while its snoop job or memory read is open;
- an I/O write that takes effect while one of its snoops is unanswered.

A read of ``ERR_CNT[TRK_TIMEOUT]`` must show at least the timeouts the monitor is sure of,
and a ``TRK_TIMEOUT`` log record must carry the address and requester of a request that
timed out or lived long enough to, and its tracker number when the monitor knows it. Waits
that the ports do not show (a write response, a read held behind a write) are not
modeled, apart from the write of a CleanShared described below, which is why the count is
checked only from below.

An AXI read of a line belongs to the oldest open request of the line that can still read
memory. A request reads memory at most once, a read only before its data has left, and a
partial write only while no dirty data has come home for it. A read given to a request that
then gets RetryAck, or that hands the line on before its own timeout can have fired, moves
to the next request of the line that can read.

A CleanShared whose owner sends its data home waits for the B of the memory write of that
data. The monitor takes the first B of the line after the data came as that write's,
because the slice holds any later write of the line until then. If a SnpUnique of the
CleanShared or its Comp leaves before that B, the timeout must have closed the wait, so the
monitor counts a timeout there and fails it when it comes before the earliest firing. A
SnpUnique of a CleanShared is taken as the recall of its owner only after such a timeout or
a B error on the line. When the SF still lists an owner that the CleanShared left in UC
beside a failed or closed write, the owner must have been recalled before the Comp.

The Comp must carry DERR after a recall, after the timeout of the write wait, and when the
timeout leaves the owner's data unwritten (the owner never answered, or its data never
came). Otherwise it must be OK, except that DERR is also taken when the line got a B error
while the CleanShared ran, because that error may be a victim write's, or when the B came
late enough for the timeout to have fired first.

A recalled owner that answers I leaves the SF, unless it sets wbpend. One that answers in
any other state, or never answers, stays listed as a sharer only, and from then on the
monitor does not take it as the owner. When the recall brings no data home, the restore
pass puts the failed line back poisoned. Once the write has failed, whether its B error
came before the recall or after the Comp, the monitor therefore marks every chunk of the
line poisoned, and every later read must carry poison in each chunk. A newer value of the
line seen before a late B error (a writeback or an I/O write, for example) takes over and
cancels the marking.

A grant that makes a core the owner of a line while a write of that line is in the write
queue must be UD, unless the slice read its data from memory. The monitor counts a write
as queued from the cycle its AWVALID is first seen until an OK B. A write whose B carries
an error counts until a later write of the line is answered OK or a MakeInvalid of the line
completes, because until then the line keeps one dirty copy, in the queue, the LLC or a
core. The check is made when the grant leaves. No write of the line can enter the queue
between the grant's directory pass and the grant, because the requester's tracker holds
the line. A write that entered the queue before that pass but whose AWVALID comes only
after the grant is not seen, for example a victim write held behind an earlier write of its
line whose B came before the grant.

Back-invalidation timeout
-------------------------

The monitor follows every back-invalidation job from its first SnpCleanInvalid, which is on
the SNP port in some cycle F. The job started in a cycle J that the ports do not show. The
specification puts F at J + 3 or later, so J is at most F - 3. For the earliest start we
take the later of two cycles. One is t - 2, where t is the last cycle before F in which the
SNP port was idle while the slice's SNP counter was nonzero the cycle before. The other is
F - 74 less the cycles since t in which that counter was zero. The counter is followed from
the credit pulses and the flits, one cycle behind the pulse as the Link layer section says.
While the snoop waits for SNP credit, t stays where the credit ran out, so the window
widens to cover the wait. With B and D read from the registers at the first snoop, the
first run of the entry's timer fires between (B - 1) x D + 1 cycles after the earliest start
and B x D cycles after the latest, unless every SnpResp of the job came before. A second run
covers data still owed (a SnpResp with dhome, or an owner that had not answered when the job
ended) and fires in the same window counted from the end of the job, unless both SnpData
beats or the owner's SnpResp with dhome clear came before. It logs ``UNCONTAINED`` and
logs ``BI_TIMEOUT`` only when the first run did not. Four cycles of slack cover a SnpResp
that is at the port but not yet counted.

From this the monitor checks:

- every read of ``ERR_CNT[BI_TIMEOUT]`` lies between the runs that surely fired since the
  last clear and those that may have;
- every ``BI_TIMEOUT`` log record names node 0 and the line address and entry of a job that
  may have timed out;
- a new job of an entry starts only once the previous job of that entry can have ended, by
  its SnpResps, its data or its timeouts;
- a back-invalidation snoop never goes to a core that has not yet answered an earlier snoop
  with the same HTID. Every snoop gets exactly one SnpResp (specification, Snoops and
  snoop responses), so that core may still send the older one, and the slice would count it
  for the new job and could drop a holder from the SF, which must stay a superset of the
  caches (specification, Coherence).

A core that has not answered when the first run fires can still answer in the data run
that follows. The run takes the SnpResp of every snooped core, owner and sharers alike, and
the core is not put back, unless it answered in a state other than I or with wbpend. The
owner's answer there is no stray, while a sharer's is still logged ``RSP_STRAY``. A wbpend
answer of the owner taken there is counted for the core's crossing writeback. The run
closes on its own timer, in the window of the second run above, when both SnpData beats are
in, or when the owner answers with dhome clear. A SnpResp that comes more than four cycles
after the latest close is a stray, and its core stays listed. The same holds after the
latest first firing when no data run can follow. A SnpResp within four cycles of a close,
or in the window of the first firing when a data run may not follow, can go either way,
and the monitor then accepts the core as listed or not.

An answer near the close is still either taken or a stray as a whole. A taken owner answer logs
no ``RSP_STRAY``, and when nobody else is left to put back, the entry frees without a
reinstall and evicts no other line of the set. A stray answer is logged and leaves its core
listed beside the reinstall. The ports show the listing only through later snoops, so the ``bi_race_*``,
``bi_late_*`` and ``late_pay_bi*`` tests check this per answer. They probe with a
ReadUnique of the line and count the back-invalidations of other lines of the set.

The start delay itself cannot be seen at the ports, because nothing there shows J. A slice
that starts its timer too early is caught by a timeout that comes before the window, and one
that starts it late (at the snoop, for example) by a timeout that does not come.
``bi_snoop_credit_wait`` holds the snoop of a job for 600 cycles for want of SNP credit, and
the core answers at once in one round and 600 cycles after the snoop in the other. Only the
second is past B x D counted from the job start, and the test expects exactly one timeout.
That expectation assumes that the snoop engine takes the job within a few hundred cycles of
the miss, which the specification does not bound.

UNCONTAINED
-----------

The monitor predicts ``ERR_CNT[UNCONTAINED]`` from every case the specification lists. A B
error on AXI adds one. A back-invalidation entry adds one when the close at its first
timeout fills a line of which one SnpData beat came with poison, or when its second timeout
runs out with promised data missing. An uncorrectable SF tag in both copies adds one, and an
uncorrectable LLC tag may add one, because the slice cannot tell whether its line was dirty.
The ports do not show array errors, so a test that injects one calls
``ref_uncontained(sure)`` once the slice has found it. Every read must lie between the events
that surely were counted since the last clear and those that may have been, and with every
answer far from a timeout window the two are equal. Each ``UNCONTAINED`` log record must
name node 0 and the line, BRESP and write slot of a B error, or the line and entry of a
back-invalidation that may have logged one.

At the end of every test the environment reads ``ERR_CNT[UNCONTAINED]``, every log entry and
the first event, so the count and every record that the log kept are checked in every test,
together with the other record checks above.

Grant order between classes
---------------------------

The arbiter's checker and its proof hold the grant order of Retry and credit grants on the
arbiter's own signals, and the monitor holds it at the ports so that a wrong order shows in
the top-level tests too. The ports do not show which classes have room, except in two cases.
With every share 0 the pool holds all 64 trackers, so every class has room whenever a grant
goes out, and a class with a share of 64 or more always has room then. The monitor checks
the order only against such classes.

Grants leave in the order the arbiter picks them, but a grant can wait in RSP egress.
Egress holds nothing in a cycle in which the RSP port is idle while the counter was nonzero
the cycle before, so a grant that leaves after such a cycle t was picked no earlier than a
few cycles before t. A retry whose RetryAck left 16 or more cycles before t was then surely
queued. The monitor keeps the retries in the order their RetryAcks left and takes each
grant to the oldest retry of its class. The grant fails when that retry is of another node,
and every older retry surely queued with room counts the grant as one that passed it over.
A retry passed over by more than ``QOS_AGING`` grants fails. A changed ``QOS_SHARE`` or
``QOS_AGING`` restarts these counts and suspends the checks until a grant is surely picked
under the new value. Once more than 112 retries are owed the overflow may be in use, and
the checks stay off until none is owed. ``grant_order_classes`` and ``mix_qos_regs`` give
these checks their load. The latter writes every share 0, or one share of 64 or more, in
three of ten draws. The monitor prints the number of grants it checked in an ``ORDER``
line.

The ``qos_order_*`` tests check the order between classes at any setting, because their own
traffic shows every class's room. All 64 trackers are held by ReadShared whose CompAck the
test withholds, each class up to its share and the pool shared out at random, and 88 reads
in the four classes are then retried. The test frees one tracker at a time, from a class
whose free leaves a queued retry with room, and keeps a model of the queue, the trackers of
each class and the aging counts. Every PCrdGrant must go to the retry that the
specification picks and to a node owed a grant of its class, and no queued retry may be
passed over more than ``QOS_AGING`` times while its class has room. New reads of a class
with two or more queued retries go in around the frees. At most one tracker is free then,
and the owed grants need it, so these reads must get RetryAck. Then 32 grants are held
unused, so no grant may leave and four freed trackers stay free. New reads of every owed
class go in one at a time, and each must be accepted or retried as the model's counts of
held trackers and owed grants decide. The five tests run at the reset registers, with
``QOS_AGING`` 4, with uneven shares and ``QOS_AGING`` 2, with shares adding up to 64 (a
pool of one tracker) and with every share 0 and ``QOS_AGING`` 3.

Room for new requests
---------------------

The ``retry_*`` load tests check at the ports that a new request is accepted while its class
has room beyond the grants owed. A request counts as open from its first REQ flit until 32
cycles after it completes (400 for an I/O write), which covers the CompAck or memory write
that frees its tracker later. The grants owed in a class are taken as its RetryAcks less its
PCrdGrants, and the rest of its open requests as trackers it holds. Both overstate what the
slice sees, so a RetryAck fails only if, in every cycle from its request's arrival until three
cycles after it left, the class had at most its share of open requests (itself included, with
shares adding up to 64 or less), or the pool had at least three trackers beyond those in use
and the grants owed. The three cycles cover a RetryAck that is decided but not yet sent.

The ``accept_*`` tests and ``grant_limit`` use the model of the ``qos_order_*`` tests with every grant slot taken.
All 64 trackers are held, 32 reads are retried, one per core, and every core keeps its
PCrdGrant unused. Retries sent after that wait beside free trackers, and new reads then go
in one at a time with a known answer. The shares are at reset.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Case
   * - ``accept_pool_room``
     - Every class holds 16 trackers and 5 grants are owed. Trackers are freed until class 1
       holds 12 and the classes hold 20 beyond their shares. Seven new class 1 reads must be
       accepted and the eighth retried
   * - ``accept_pool_short``
     - As ``accept_pool_room`` with 12 grants owed, so new reads of all four classes are
       retried. Five more free pool trackers then let exactly one read in
   * - ``accept_own_share``
     - Class 3 holds 40 trackers, so the pool is full. Class 0 is 3 below its share with 2
       grants owed, so one new class 0 read is accepted and the next is retried, as are reads
       of classes 1 and 2
   * - ``accept_aging``
     - ``QOS_AGING`` 2. Eight retries of mixed classes wait while the pool has 16 free
       trackers. Each held grant that is used lets one grant out, and 8 of 12 new reads sent
       beside them must be accepted. No retry may be passed more than twice
   * - ``grant_limit``
     - Two class 1 retries wait beside free trackers and no grant may leave. One resend lets
       exactly one grant out, and the next may leave only once the oldest unused grant is
       reclaimed, ``GRANT_RECLAIM`` + 3 cycles after it left

``+grant_max=16`` scales these set-ups and ``qos_order_*`` to 16 grant slots, which runs
the acceptance checks against an arbiter with 16 slots.

Arbiter corners
---------------

The ``arb_*`` tests put one event of the arbiter next to another in the same cycle or a few
cycles apart. Every tracker is held by the test's own reads, and ``GRANT_RECLAIM`` is 0x100,
so that an unused grant whose PCrdGrant is on the RSP port in cycle L is reclaimed in cycle
L + 259 when nothing holds it back. The reclaim frees a tracker, and the PCrdGrant that it lets
out shows its cycle at the ports. Each test prints what it saw per offset in a ``NOTE`` line,
so two versions of the arbiter can be compared cycle by cycle.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Case
   * - ``arb_reclaim_same_key``
     - Every share 0. A core holds one class 1 grant while a class 3 retry waits for a
       tracker, and resends from 3 cycles before to 9 cycles after L + 256. The resend must be
       accepted when it arrives by L + 256 and retried from L + 258, with one
       ``GRANT_RECLAIM`` and one ``LATE_GRANT``. In every late round the next grant comes the
       same number of cycles after L + 259, or one cycle later when the resend arrives within
       3 cycles of L + 256 and its late grant may hold the reclaim back
   * - ``arb_reclaim_other_key``
     - As above, with a second core resending its own live class 2 grant, a third core
       resending a class 0 grant reclaimed long before, or both, from 4 cycles before to 6
       after the reclaim. A live resend must be accepted and must not move the next grant. A
       late one may move it by two cycles at most, one for the hold-back and one for its
       RetryAck taking the response register. Each round logs one ``GRANT_RECLAIM`` record
       and every ``LATE_GRANT`` record
   * - ``arb_accept_limits``
     - Class 3 holds 38 trackers, 32 of them for unused grants, so the pool has 2 free
       trackers for 2 owed class 1 grants, and class 0 is one below its share. The 32 grants
       are reclaimed in consecutive cycles, a class 3 read is freed beside the first reclaim,
       and the reclaims let the owed grants out. A new class 1 read arrives (seed - 11) cycles
       from the first reclaim (``+offset=<n>`` overrides it), and a class 0 read one cycle
       later. The class 0 read must be accepted. The class 1 read must be retried when it
       arrives 8 or more cycles before the reclaim and accepted when it arrives after it
   * - ``arb_prefetch_owed``
     - Class 3 holds its share and the whole pool with a retry owed, so 24 trackers are
       free. PrefetchRead is accepted with 24 free at ``PF_THRESH`` 24 and declined with 23
       free, also in class 3, which would otherwise be retried. A tracker held for an unused
       grant does not count as free, and a credited PrefetchRead with a live grant is
       accepted at ``PF_THRESH`` 100
   * - ``arb_grant32_short``
     - 32 grants (28 of class 3 and 4 of class 0) leave back to back and take every grant
       slot, while four more class 3 retries wait. Half the class 3 cores resend 2 cycles
       before their deadline and must be accepted. The other 16 grants
       are reclaimed, each grant after the first 32 must leave no earlier than the reclaim
       that freed its tracker, and the 16 late resends are counted ``LATE_GRANT``
   * - ``arb_qos_regs_owed``
     - 96 retries of all classes wait while ``QOS_SHARE`` and ``QOS_AGING`` are written
       eleven times, three of them with the value held. The model takes a changed value
       from the next cycle with every aging count and the grant-order bound restarted, keeps
       them through an unchanged write, and checks every grant as in ``qos_order_*``

Within a class the order is fixed at the ports whatever the shares. The ``bw_llc_hit_classes``
and ``bw_llc_hit_delays`` tests, ``io_write_mix_classes``, ``io_write_qos_aging`` and the ``atomic_mix_*`` tests keep a
queue per class of the requesters that got RetryAck, in the order the RetryAcks leave, and a PCrdGrant of the class
must go to the requester at the front. The rule holds while no more than 128 retried
requests wait in all, and these tests keep at most 128 requests outstanding, so a deeper
queue fails too. They also check that RetryAck, PCrdGrant and Declined carry htid
0 with resp, err and the four flags 0, that PCrdGrant carries txnid 0, and that no grant is
still owed at the end. Each test prints its retries, grants and deepest queue per class.

Failed nodes
------------

The monitor keeps the debts of every node as the ports show them: each snoop until its
SnpResp, data promised home by a SnpResp with dhome until both beats come, and WrData from
each CompDBIDResp or DBIDResp until its beats come. A snoop can have become a debt from the
earliest cycle its timeout could fire, and data from the promise or the DBID response. A
debt is sure once the monitor has closed the wait by its own timeout model. So for each
node we keep the earliest cycle at which its fence clock can have started and the cycle
since which it has surely owed without a break, with the ``FENCE_LIMIT`` values that the
clock could have taken (a write of less than 64 stores 64).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - ``FENCE_CORES`` and ``FENCE_IO`` reads
     - A set bit names a node whose clock can have run out, and a clear bit never names
       one that has surely owed for L x 256 + 48 cycles
   * - ``UNCONTAINED`` record with info 0x8000, ``FENCED_OWNER`` record
     - Names a node that can be fenced
   * - ``ERR_CNT[FENCED]`` reads
     - Between the REQ, RSP and DAT flits of surely fenced nodes and those of nodes that
       may be fenced, since the count was last cleared
   * - Reuse of a tracker
     - No snoop, Comp, CompDBIDResp, DBIDResp or CompData carries a newer generation of a
       tracker while a node surely owes it data
   * - Snoops
     - None goes to a core more than 2 cycles after the monitor knows it is fenced
   * - Completion bound
     - The step of a request that was open while some node's clock may have run gains
       2 x F, with F = 256 x L + 48 and L the largest limit such a clock may have taken. A
       node that may be fenced keeps its clock for one more limit, because the slice holds
       its debts until the fence

The monitor knows a node is fenced once its clock has surely run out, or once a register
read or log record has shown it. From then it drops the node's RSP and DAT flits unseen,
takes its REQ flits as malformed, ends the node's snoops (a sharer answers I, an owner's
data is lost, so the request is served poisoned) and cancels its debts. A request of the
node that was already in a tracker may end with the error completion of a malformed
request. Once the fence is possible, a job that waits for the node may end as if its
timeout had fired, and the node's debts no longer keep a tracker or generation out of use.

Directed tests
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it shows
   * - ``rs_miss``
     - ReadShared that misses everywhere is served from memory and granted UC
   * - ``rs_llc_hit``
     - ReadShared that hits the LLC is granted SC and the LLC keeps the line
   * - ``rs_owner``
     - Forwarding from an owner, M to SD and E to SC
   * - ``rs_sharer_fwd``
     - Forwarding from a sharer on an LLC miss, and the fallback when the sharer has lost
       the line
   * - ``ru_31_sharers``
     - ReadUnique of a line held by 31 cores
   * - ``upgrade``, ``upgrade_race``
     - Upgrade, and two upgrades meeting on one line
   * - ``wb_llc``
     - Dirty and clean writebacks and Evict, LLC allocation, dirty victims to memory
   * - ``prefetch``
     - Prefetch accepted, and declined below the threshold
   * - ``wb_cross_snoop``
     - A writeback crossing a snoop to the same line (required corner case): a dirty
       writeback and an Evict against SnpSharedFwd, and a clean writeback against
       SnpUniqueFwd
   * - ``bi_victim_req``
     - An SF eviction whose back-invalidation meets pending requests from the victim core
       (required corner case)
   * - ``atomic_modified``
     - An atomic to a line held Modified in a core (required corner case)
   * - ``retry40``
     - 40 requesters retried at once, then all granted (required corner case)
   * - ``poison_wb``
     - Poisoned memory data forwarded to a core and written back (required corner case)
   * - ``fill_full_set``
     - A fill in flight keeps its SF way while misses fill the same set
   * - ``wb_dirty_clean``
     - Dirty then clean writeback of one line, then eviction and re-read
   * - ``bank_mix``
     - Concurrent bank returns into the line buffers, mixing hits, writebacks and victims
   * - ``io_write_shared``
     - I/O full and partial writes to lines held by several cores, then core reads
   * - ``reset_mid``
     - Reset in mid-traffic; no port accepts a transfer during reset and initialization,
       then a request and an APB access in the first cycle each is allowed
   * - ``atomic_then_mixed``
     - An atomic followed in the next three cycles by a ReadNoSnp, a ReadShared and a
       WriteNoSnp to its line from three other nodes, with the line in memory, dirty in
       the LLC or Modified in a core, then again with the DAT credits used up first, with
       compare-and-swaps that do not match on lines from memory, and with 24 reads of other
       lines sent just ahead to keep the DAT channel busy. The two reads
       get their data after the atomic's and in that order, both see the atomic's result,
       and a later read sees the write. The reference monitor checks the same order for
       every line in every test
   * - ``victim_then_io_write``
     - A dirty LLC victim whose memory write is slow, followed at once by an I/O write and
       a read of the line; once with a full write and once with a partial write that must
       merge over the victim data. Memory ends with the I/O write
   * - ``wb_cross_back_invalidation``
     - Core 0 writes back all 16 lines of a full SF set while a miss in the set
       back-invalidates one of them, so the writeback crosses the SnpCleanInvalid. No
       ``WB_UNLISTED`` is logged and every line reads back its last value

Random tests and measured figures
---------------------------------

``random_sets4``, ``random_sets16``, ``random_sets64`` and ``random_sets1024`` run the
traffic generator (shared instruction streams replayed by many cores, private data, true
and false sharing, atomic contention) with backpressure on every channel, starting from
random initial state. Each confines the traffic to the given number of sets, so that the
small ones force SF and LLC victims and back-invalidations. ``make test`` runs each of them
on two seeds of its own, and ``make sweep`` on many more.

The ``mix_*`` tests run the same generator with what the plain random test leaves out.
In ``mix_cached_atomics`` and ``mix_excl_bi`` the I/O writes and atomics go to lines that
cores hold, beside their evictions, and ``mix_excl_bi`` puts many exclusive pairs on 4 SF
sets, where back-invalidations never stop. ``mix_read_errors`` answers SLVERR for every
fourth code line and ``mix_ecc_flips`` puts single-bit errors into the SF and LLC arrays,
both with the scrubber on. ``mix_qos_regs`` writes random ``QOS_SHARE``, ``QOS_AGING``,
``PF_THRESH`` and ``GRANT_RECLAIM`` values three times during the run, and
``mix_short_timeouts`` runs with timeouts short enough to fire if any answer were slow.
In ``mix_axi_extreme`` memory takes an AXI handshake in 8 % of cycles, leaves a gap before
60 % of its responses and answers after 1 to 900 cycles, so responses come back far out of
order, and the mesh gives one outbound credit per channel. The mesh returns that credit only
once the slice advertises its own after initialization. Nothing may time out. Under
this load credited resends wait long in the REQ buffer, and the slice reclaims no grant of a
requester and class while one of their credited requests waits there. A resend takes its
grant when it leaves the REQ buffer, so one that arrived after its own grant was reclaimed
can take a grant that leaves while it waits. The reference monitor follows both rules, and
counts a grant as surely reclaimed only 32 cycles after its deadline and after the last such
wait, which it takes from the resend's arrival to its RetryAck or first answer.
A home write or atomic to a cached line starts only while no core has a request of that line
in flight, and cores leave the line unwritten until the write is proven by its read-back or
CompData, so the memory-value checker can still judge every read. The generator never sends
MakeInvalid, and no random test mixes B errors or timeouts that fire, because the checker
cannot follow the data those leave behind.

The ``random_sets*`` rows of ``dv/tests/list.txt`` pass ``+draw_reclaim``, and those tests
then write a random ``GRANT_RECLAIM`` once initialization is over. Every ``mix_*`` test
draws one at its start, and ``mix_qos_regs`` draws again each time it writes its QoS
registers. Half the draws lie from 0 to 0x3ff, where a credited resend held up by
backpressure can come after its grant was reclaimed, and the slice stores 0x100 for a value
below 0x100. The other half lie from 0x400 to 0x1000. Each reclaimed grant is matched by
exactly one credited resend that finds no live grant, so at drain such a run expects
``ERR_CNT[GRANT_RECLAIM]`` to equal ``ERR_CNT[LATE_GRANT]``. ``mix_qos_regs`` expects
neither event when every value it stored was 0x400 or more. The sweep list does not pass
``+draw_reclaim``, so the sweep keeps the reset value of 0x1000.

``make sweep`` runs the seeds of ``dv/tests/sweep.txt`` outside CI, in a build of its own
without coverage: 50 seeds of the four tests above, ``bank_mix``, ``malformed_mix`` and
``malformed_mix_qos0``, and 20 seeds of each ``mix_*`` test, ``timeout_regs_traffic``,
``dbuf_writer_mix``, ``dbuf_shared_mix``, ``snp_late_random``, ``fence_silent_storm`` and
``p0_wait_traffic``. Every run there is named ``test@seed``. A seed that fails stays in the
sweep and is listed in ``dv/tests/known_issues.txt`` with its reason. The README gives the
result of the last sweep.

The figures are measured by ``make test`` and printed as ``FIGURE`` lines.

.. list-table::
   :header-rows: 1

   * - Test
     - Figure
     - Target
   * - ``lat_llc_hit``
     - Unloaded LLC-hit read, REQ flit in to first DAT flit out
     - at most 14 cycles
   * - ``bw_llc_hit``
     - 32 cores, LLC-hit reads at uniform random addresses, 20,000 cycles after warm-up
     - at least 0.45 lines per cycle
   * - ``lat_llc_hit_scrub``, ``bw_llc_hit_scrub``
     - As above, with the scrubber enabled at interval 0. In ``bw_llc_hit_scrub`` every
       set also holds a clean marker line with a single-bit data error that only the
       scrubber reads, and the window lasts until the walk has corrected all 1,024 of them,
       at least 20,000 cycles. The walk time is printed as ``scrub_walk_loaded``
     - as above, and the walk within 1,024 x (74 x 2 + 96) cycles with one ``LLD_CE``
       per marker
   * - ``lat_llc_hit_wb_pending``
     - LLC-hit read sent 0 to 8 cycles after a read whose corrected beat waits in the
       write-back queue of the data array, worst over the offsets, and the same pairs of
       reads without the error (``llc_hit_latency_pair``) for comparison
     - none (a measurement, the target above is for the unloaded read)
   * - ``atomic_distinct``
     - Atomic throughput: every core keeps an AtomicAdd in flight on each of its four
       LLC-resident lines for 6,000 cycles, in operations per cycle
     - none (a measurement)
   * - ``bw_llc_hit_classes``, ``bw_llc_hit_classes_scrub``
     - As ``bw_llc_hit``, but every core keeps three ReadShared in flight, each in a QoS
       class drawn per request, and drops every line as soon as it has read it. The registers
       stay at reset, and the second test enables the scrubber at interval 0
     - at least 0.45 lines per cycle
   * - ``bw_llc_hit_delays``, ``bw_llc_hit_delays_scrub``
     - As ``bw_llc_hit_classes``, with the delays of real cores and a real mesh. A core
       tops up its reads only on its own turn, which comes every 1 to 15 cycles. It sends
       CompAck 0 to 4 cycles after the data and resends a retried read 0 to 20 cycles after
       its PCrdGrant. The mesh hands each flit from the slice to its node 0 to 3 cycles late.
       The RetryAck and PCrdGrant counts of the window are printed as well
     - at least 0.45 lines per cycle
   * - ``io_write_mix_classes``
     - The 8 I/O agents keep 16 WriteNoSnp each in flight to random lines that no cache holds,
       half of them full lines and half 1 to 32 bytes, each in a class drawn per request.
       Completed writes per cycle over 20,000 cycles, after which every line is read back
     - none (a measurement for comparing trees)
   * - ``io_write_qos_aging``
     - As ``io_write_mix_classes``, but half the writes go to 256 lines placed in the LLC
       beforehand and half to lines never used before. The test runs twice on one slice, at
       the reset registers and with ``QOS_AGING`` 16, and both rounds replay one stimulus
       stream on lines of their own. The LLC lines and 256 of the new ones are read back.
       It runs without the reference monitor, which keeps an I/O write that hits in the LLC
       open until a later request to the line completes and then takes over 900 s
     - at the reset registers at most 2 % fewer writes per cycle than with ``QOS_AGING`` 16

Error, robustness and target tests
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it shows
   * - ``atomic_contention_1``, ``_2``, ``_4``
     - All 32 cores doing atomics on one line with 1, 2 and 4 outstanding each; every
       request completes within 3,000 cycles of its first send, and the final value
       matches the ALU model
   * - ``malformed_mix``, ``malformed_mix_qos0``
     - Two agents (core 31 and I/O agent 39) inject one malformed message per 100 while
       the others run well-formed traffic. Every injection is counted once in its class,
       well-formed traffic completes with correct data, and at drain the tracker-busy
       counter stands still and 64 fresh requests are accepted without RetryAck. The
       ``GRANT_RECLAIM`` count must match the reference monitor's count of grants left
       unused. The second test puts every node in QoS class 0
   * - ``axi_rerr``
     - SLVERR and DECERR on R deliver poison
   * - ``axi_berr_victim``
     - B error on a victim write, with and without a held read
   * - ``mem_timeout_reuse``
     - Memory slower than the tracker timeout, then reuse of the tracker; late beats are
       dropped and logged
   * - ``missing_write_data``
     - WrData and CompAck withheld under a short tracker timeout; the line is written
       with the missing chunks poisoned
   * - ``excl_pair``
     - ExclLoad and ExclStore, succeeding and failing against a competing write
   * - ``io_partial_write_miss_poison``
     - A partial I/O write that misses everywhere over a poisoned chunk keeps the poison
       of the chunks it does not fully cover
   * - ``registers``
     - Reset values, access types, PSTRB handling, PSLVERR cases, write-one-to-clear
       status and the interrupt enable
   * - ``retry_qos0_4``
     - All 40 requesters in QoS class 0 keep six reads in flight against slow memory, 480
       in all, so more than 128 requesters wait in the class queue. Every request
       completes, every RetryAck is followed by one PCrdGrant, no credited resend is
       retried, and no grant is reclaimed or late
   * - ``retry_mixed_extreme``
     - The same with the requesters spread over the four classes, under three settings of
       ``QOS_SHARE``: class 0 with share 0, shares adding up to 110, and class 3 holding all
       64 trackers. The checks hold whatever the share rule is, and the test prints the
       requests, retries and worst latency per class for the rule to be checked against
   * - ``retry_after_burst_io``
     - All 40 requesters send eight reads each at once. From then on every core keeps one
       LLC-hit ReadShared in flight and every I/O agent two requests, half ReadNoSnp and
       half WriteNoSnp, each in a class drawn per request. A core waits 0 to 10 cycles before
       its next read, and a requester resends 0 to 20 cycles after its PCrdGrant. The 48
       requests fit in the trackers, so once the grants owed after the burst are paid, new
       requests should go in. Over the 10,000 cycles after the last burst read completes
       there are at most 0.1 RetryAcks per request, and none while the class had room (see
       Room for new requests). ``retry_load_probe`` runs the same load with its sizes,
       classes, delays and ``QOS_*`` registers taken from plusargs and prints the figures
       without a target
   * - ``qos_aging_zero``
     - ``QOS_AGING`` written 0 reads back 1 and ``GRANT_RECLAIM`` written 0 reads back
       0x100, both without PSLVERR. With class 0 at share 0, classes 1 to 3 keep four reads
       per requester in flight against slow memory, so every tracker is busy and they keep
       being retried. Sixteen class 0 reads must complete within 30,000 cycles while reads of
       the other classes still wait for grants, and every RetryAck gets its PCrdGrant
   * - ``grant_reclaim_no_credit``
     - A requester holds its PCrdGrant without resending. The grant is reclaimed and logged
       after ``GRANT_RECLAIM`` cycles, its tracker frees, and the credited resend that
       follows is accepted as a new request and logged ``LATE_GRANT``
   * - ``grant_reclaim_egress_held``
     - With one RSP link credit, held back by the mesh for 3,000 cycles after a RetryAck,
       and ``GRANT_RECLAIM`` at 0x100, the PCrdGrant waits in RSP egress far longer than
       the reclaim time. Its time starts only when it leaves, so the credited resend is
       accepted and nothing is counted ``GRANT_RECLAIM`` or ``LATE_GRANT``
   * - ``missing_snoop_data_bi``
     - A back-invalidation whose snoopee sends only the first of its two SnpData beats. At
       ``BI_TIMEOUT`` the line goes into the LLC with the four chunks of the missing beat
       poisoned, a later read sees that, and ``BI_TIMEOUT`` and ``UNCONTAINED`` are logged
   * - ``missing_snoop_data_fwd``
     - A Modified owner answers SnpSharedFwd with data home promised and never sends it. The
       requester gets CompData with data 0 and every poison bit set at the tracker timeout
   * - ``fwd_data_lost``, ``fwd_data_lost_half``, ``fwd_data_lost_sharer``,
       ``fwd_data_lost_half_sharer``
     - A dirty owner, alone or as SD beside a sharer, answers SnpSharedFwd with I, dhome and
       pdirty and sends no SnpData beat, or only beat 0, before the tracker timeout. The
       requester gets CompData SC with every poison bit set. After it drops its copy
       silently, a read from another core is served SC from the LLC without a memory read,
       with the beat that came and every missing chunk poisoned
   * - ``missing_atomic_operand``
     - Atomics whose WrData never comes, on an LLC line from an I/O agent, on a memory
       line from a core and on a line Modified in a core, return one CompData beat of zeros
       with poison set and write nothing, which a following atomic and reads check. The
       slice may end such an atomic without snooping the line, and the reference monitor
       accepts that
   * - ``extra_beats``
     - A third WrData beat with other data, a beat for an I/O write that already has its
       line while it waits behind a slow read, and beats for a tracker closed by a CompAck
       timeout, sent again once a new write holds that tracker with all 64 busy. Each is
       logged ``DAT_STRAY`` and every write reads back its own data
   * - ``dat_wrong_node``
     - WrData of a writeback, of an I/O write and of an atomic operand, SnpData for an I/O
       write's snoop of a Modified owner and SnpData for a back-invalidation, each sent
       with the right htid from a node that is not the expected sender and ahead of the real
       data. Each beat is logged ``DAT_STRAY`` with its node, no timeout follows, and reads
       of every line see the real data only
   * - ``axi_berr_held_read``
     - A B error on a victim write with a read held behind it, with the LLC's dirty copy
       counted by the single-writer checker, so the test fails if the line is dirty in the
       LLC and in a core at once
   * - ``bi_lost_response``
     - A back-invalidation whose SnpResp never comes, with its set idle afterwards. Within
       ``BI_TIMEOUT`` plus 1,000 cycles its entry is free again, which eight simultaneous
       back-invalidations held by slow answers show by using all eight entries. The job and
       the silent owner's data run log one ``BI_TIMEOUT``, and a later ReadUnique of the
       line snoops the core that never answered
   * - ``bi_timeout_dirty_home``
     - Every line of an SF set is held SD by core 1 and SC by core 2, and a new line evicts
       one of them. Core 1 sends its dirty data home and core 2 keeps its copy and never
       answers. After the timeout a ReadUnique from core 0 must invalidate core 2, and once
       core 0 has dropped the line and dirty lines have pushed it out of the LLC, a read
       from memory must return core 1's data. The single-writer checker watches the LLC
       tags throughout
   * - ``bi_timeout_dirty_owner``
     - Every line of an SF set is held SD by core 2 and SC by core 1, a new line evicts one
       of them, and neither core answers. After the timeout a ReadShared from core 4 must be
       forwarded by core 2, an Upgrade from core 2 must be granted UD, and after core 2's
       writeback a read must return its data
   * - ``bi_dropped_resp_data``
     - Core 0 holds every line of an SF set dirty and answers the back-invalidation of one
       with its SnpData and a SnpResp in state 6. The response is logged ``RSP_STRAY`` with
       its state and htid, the entry times out once with nothing uncontained, the line is
       in the LLC, and a read returns core 0's data
   * - ``rsp_unknown_opcode``
     - Twelve RSP flits with opcodes 0, 9, 12 and 15 are each logged ``UNKNOWN_OPC`` with
       channel RSP, and snoops and CompAcks still flow afterwards
   * - ``no_credit_snp_rsp_dat``
     - A flit on the SNP, RSP or DAT channel in the cycle of the first credit pulse after
       initialization, one channel per reset. Each is logged ``NO_CREDIT`` once and nothing
       else, and every credit comes home after traffic
   * - ``dbuf_shared_mix``
     - Every core keeps an AtomicAdd in flight on each of four LLC-resident lines while the
       eight I/O agents keep partial writes in flight to LLC-resident lines and to lines
       only memory holds, for 3,000 cycles. The line buffer checker holds the shared memory
       and ALU write slot to its bound, and every I/O line is then read back
   * - ``reset_credit``
     - One outbound credit per channel. The mesh returns the credit of one channel in the
       first, second, third or fourth cycle after ``rst_n`` rises, one case per reset, and a
       ReadUnique, a forwarded ReadShared and a WriteBackDirty then need every channel
   * - ``reset_flit_no_credit``
     - An RSP flit without credit in each of the first four cycles after ``rst_n`` rises,
       one per reset. The first two are ignored and the others logged ``NO_CREDIT`` once
   * - ``sf_tag_double_error``
     - Two bits flipped in both copies of an SF tag way. The next lookup drops the way
       without a snoop and logs ``SF_UE_TAG`` and ``UNCONTAINED``
   * - ``poison_bit_upset``
     - The poison bit of an LLC data chunk flipped, on a clean chunk and on a poisoned one.
       Each is a correctable error, corrected on read and counted once
   * - ``scrub_errors``
     - Single and double bit errors in the SF tags, LLC tags and LLC data, found by the
       scrubber at interval 64. Corrected values are written back, counts, log records and
       ``irq`` are checked, a clean line with bad data or a bad tag is read again from
       memory, and a dirty line with a bad chunk keeps it poisoned up to memory. I/O writes
       to one line go on while the walk passes its set
   * - ``scrub_demand_race``
     - The scrubber at interval 0 while every node runs random traffic on four sets, with
       an LLC data error put in every 50 cycles on a valid way of those sets: one bit on any
       line, two bits on a clean one. After two more walks no injected error is left in the
       array, ``LLD_CE`` and ``LLD_UE`` count no more errors than were put in and at least
       one, nothing is uncontained, and every read matched the memory-value checker
   * - ``lld_dirty_ue_read``
     - Two bits flipped in a chunk of a dirty LLC line. The first read returns that chunk
       poisoned and rewrites it in the array with its poison bit set and its data bits as
       read, a second read finds no error, the line stays dirty, and the poison reaches
       memory. ``LLD_UE`` is counted and logged once
   * - ``lld_clean_ue_once``
     - A full LLC set of clean lines, one of them with two bits flipped in a chunk in the
       lowest way. The scrubber finds it, and a core reads the line before the drop pass.
       The read goes to memory, the line leaves the LLC, and ``LLD_UE`` is counted once with
       one log record
   * - ``fill_closed_by_timeout``
     - Partial I/O writes that miss everywhere while memory answers after the tracker
       timeout. Memory receives the line with every chunk that the write does not cover
       completely poisoned, a read sees the same, and ``TRK_TIMEOUT`` and ``AXI_LATE`` are
       logged
   * - ``bi_timeout_multi``
     - Four cores each ignore one back-invalidation, sent within a few cycles of each other
       with a 4,096-cycle tick, so the entries time out on one tick. ``ERR_CNT[BI_TIMEOUT]``
       is 4 and the log holds a ``BI_TIMEOUT`` record
   * - ``compack_wrong_node``
     - A CompAck carrying a reader's htid arrives from another core. It is logged
       ``ACK_STRAY`` with that core as the node, a ReadUnique of the line waits, and the
       reader's own CompAck then releases it without a stray or a timeout
   * - ``sf_state_errors``
     - One and two bits flipped in the SF state word of a held line. One bit is corrected
       and counted ``SF_CE`` while the owner still forwards. Two bits log ``SF_UE_STATE``,
       every core gets SnpCleanInvalid, the dirty owner's data reaches the LLC, and later
       reads see it
   * - ``repl_buffer_ecc``
     - One bit flipped in every word of the LLC RRIP and SF PLRU state, and of the line
       buffers while the data of an I/O write waits there behind a slow read of its line.
       ``REPL_ECC`` and ``BUF_CE`` are counted, and the line reads back the written data.
       The word layout of these arrays is not in the specification, so the test relies
       only on a single flipped bit being correctable
   * - ``write_queue_ecc``
     - A dirty LLC victim write gets a B error. While the B is outstanding, one bit is
       flipped in every word of the write-queue data RAM, so the restore into the LLC reads
       the victim's slot with a correctable error. ``WQ_ECC`` is counted and logged with
       the line and the slot, ``AXI_BERR`` is counted once, a later read gets the line
       with every chunk poisoned, and the other lines of the set read back intact
   * - ``write_queue_ecc_held``
     - Memory holds AWREADY and WREADY low while a dirty LLC victim write waits. One bit
       is flipped in every word of the write-queue data RAM, then memory takes the write.
       ``WQ_ECC`` is counted and logged with the line and the slot, and memory receives
       the victim's data unpoisoned
   * - ``line_buffer_ue``
     - Two bits flipped in the low chunk of every line buffer word while the data of an
       I/O write waits there behind a slow read of its line. ``BUF_UE`` is counted, and a
       read of the line sees every chunk either as written or poisoned, with at least one
       poisoned. The specification gives no outcome for ``BUF_UE`` beyond the count, so
       the test asks only that the error is not passed on silently
   * - ``snpresp_bad_state``
     - A sharer answers the SnpUnique of an I/O write with state 5. The SnpResp is logged
       ``RSP_STRAY`` with the resp field, the node and the htid, the tracker timeout
       closes the snoop job (``TRK_TIMEOUT``), the write completes, and a later ReadUnique
       still snoops that core
   * - ``wb_unlisted``
     - A WriteBackClean and an Evict from cores that the SF does not list complete, their
       data is dropped, and each is logged ``WB_UNLISTED``
   * - ``axi_write_limit``
     - Forty full I/O writes to lines in no cache while memory takes 3,000 cycles per B
       response, then 256 more with B responses spread over 400 to 1,600 cycles while
       cores write back dirty lines into full LLC sets, so I/O writes and dirty victims
       compete for the last write-queue slots. The peak must be exactly 32 AXI writes
       outstanding, and every line reads back its data
   * - ``snoop_timeout_owner``
     - The SF owner of a line (dirty, then clean) sends neither its SnpResp nor data for
       the SnpUnique of a partial I/O write. After the tracker timeout the line holds the
       written bytes, every chunk that the write does not cover completely is poisoned,
       and a ReadNoSnp sees the same. A dirty owner that stays silent on the SnpSharedFwd
       of a ReadShared leaves the reader and the LLC with every chunk poisoned
   * - ``snoop_timeout_sharer``
     - A clean sharer that is not the owner sends no SnpResp for the SnpUnique of a
       partial I/O write, once with the line in memory and once in the LLC. The written
       bytes merge with the line as it was, and nothing is poisoned
   * - ``axi_berr_restore_replay``
     - A dirty LLC victim write gets a B error while I/O CleanShareds of the 16 dirty
       lines left in its set wait for slower memory writes, so every LLC way is pinned and
       the restore pass is replayed. A ReadShared of the line sent in that gap must not
       end with a UC or UD grant while the LLC holds the line dirty
   * - ``berr_upgrade_owner_dirty``
     - A dirty LLC victim write gets a B error, and before the response the line's only
       sharer upgrades. It must be granted UD. The restore pass then leaves the LLC alone,
       the core's writeback puts the line into the LLC dirty, and a later read gets the
       core's data unpoisoned. ``AXI_BERR`` and ``UNCONTAINED`` are each counted once
   * - ``lld_ue_scrub_demand``
     - Uncorrectable chunks in two LLC lines, one found by the scrubber and one by a demand
       read at every cycle offset around it, and a demand read of the scrubbed line itself.
       Each chunk is counted and logged once, and a dirty line keeps it poisoned with good
       check bits
   * - ``axi_late_detached``, ``axi_late_rresp``
     - Reads swept across a short tracker timeout, one at a time. Every memory beat that
       reaches neither the requester nor the line is counted and logged ``AXI_LATE`` once
       with its own line, tracker, RID, RRESP and RLAST
   * - ``bi_storm_min_timeout``, ``bi_storm_reset_timeout``, ``bi_storm_silent_sharers``
     - Misses that keep evicting lines of one full SF set whose holders are silent or slow,
       at the smallest ``BI_TIMEOUT`` and at its reset value, and in the third test with
       every line shared by a core that never answers and one that answers late. Every read
       completes, the set settles once the cores answer again, and no tracker stays busy
   * - ``bi_late_answer_reuse``
     - A core answers a back-invalidation after its job timed out, while a later job that
       would have come round to the owed generation waits for the same core about another
       line. The late SnpResp is counted ``RSP_STRAY``, no later job carries its htid, and
       the core stays listed for the other line
   * - ``berr_restore_bi_owner``
     - A failed victim write whose line has meanwhile been upgraded to UD and then evicted
       from the SF, with the owner silent on the back-invalidation. The restore pass waits
       for the entry and yields to the reinstalled owner, and the LLC never holds the line
       dirty beside it
   * - ``sf_tag_copy_error``
     - Two bits flipped in one copy of the SF tag way of a line held M, each copy in turn.
       The owner still forwards the next read, ``SF_CE`` counts once and nothing is logged
       uncontained, and a second read finds the copy rebuilt
   * - ``bi_late_resp_reuse``
     - A core answers a back-invalidation after its timeout, just as the same entry snoops
       it again with the same HTID, and leaves that newer snoop unanswered. Every line the
       core still holds must stay listed, so a ReadUnique of another core invalidates it
   * - ``snp_late_reuse``, ``snp_late_multi``
     - One or three sharers answer a SnpUnique after the tracker timeout. With every other
       tracker busy, a request that needs one is retried until the last late answer is in
       and then gets the held tracker, whether it arrives before, with or after that
       answer. Each late answer is logged ``RSP_STRAY`` and its core stays listed
   * - ``snp_late_live``
     - A SnpResp that arrives after the timeout has ended its job, while the tracker still
       waits with the same HTID for a CompAck, is a stray and leaves its core listed
   * - ``snp_dup_forged``
     - Duplicate, forged and stale SnpResps are logged ``RSP_STRAY`` with their node and
       HTID, and none of them completes a snoop job or brings back a held tracker
   * - ``snp_data_after_reuse``
     - SnpData that comes after its SnpResp, once the timeout has closed the wait, keeps
       the tracker out of use until every owed beat is in. The late beats, and copies of
       them sent while the tracker serves its next request, are dropped and logged
       ``DAT_STRAY``
   * - ``snp_late_bi_set``, ``snp_late_random``
     - Late answers to tracker snoops beside back-invalidations of the same SF set, and
       eight late answerers in random traffic, also on lines where they have a request in
       flight (an Upgrade, for example)
   * - ``fence_silent_storm``
     - Core 0 holds a full SF set and stops answering for good while 24 cores read new lines
       of the set beside random traffic. Core 0 is fenced, every read completes within the
       bound, no snoop reaches core 0 afterwards, and its late answers count ``FENCED``
   * - ``fence_dirty_owner_inflight``
     - A forwarding snoop, a ReadUnique, an atomic and a back-invalidation wait for a dirty
       owner when it is fenced. Each line is served and stored poisoned and logged
       ``FENCED_OWNER``
   * - ``fence_timeouts_64``
     - 64 ReadUniques time out on one silent sharer, which holds every tracker until the
       fence. Then 64 new reads go in without a retry
   * - ``ucl_upgrade_retried``, ``ucl_upgrade_chained``, ``ucl_owner_upgrade``
     - An Upgrade from a sharer of an unconfirmed line, retried or waiting in the chain, is
       served with the newer data. The owner of an unconfirmed line gets its own dirty data
       back UD, or poison when it holds that data back, and the owner of a confirmed line
       keeps its copy with a Comp
   * - ``fence_limit_floor``, ``fence_limit_lowered``
     - Answers 80 cycles inside the smallest limit, once after 20,000 cycles in egress, do
       not fence. A limit lowered while an answer is owed applies only to later debts
   * - ``fence_late_data_reuse``, ``fence_late_data_fenced``
     - SnpData and WrData held past the timeout keep their tracker out of use, so four
       writebacks that need it wait until the beats come. Sent after the fence, the beats
       are dropped and counted ``FENCED``
   * - ``fence_request_chained``, ``fence_request_mid_pass``
     - A core is fenced while its ReadShared waits in a line's chain behind a running job,
       and while its ReadUnique waits between its two passes. Each request gets the error
       CompData, memory is not written, the next reader of the first line is served by the
       new owner and that of the second from the LLC, which took the dirty owner's data
   * - ``berr_bi_buffer``, ``berr_bi_buffer_lost``
     - A failed victim line is upgraded to UD and written by its only sharer, and then
       back-invalidated before the B error. The core answers from 40 cycles before to 41
       after the B response, or never. Reads see its data or poison, and the LLC never
       holds the line dirty beside a dirty core copy
   * - ``clean_shared_late_berr``
     - A CleanShared takes a dirty owner's data home and leaves the owner in UC, and the B
       error of the memory write comes long after the tracker timeout. The slice must
       recall the owner and complete with DERR before the B, and log one ``TRK_TIMEOUT``.
       The owner answers the recall with its clean copy (odd seed) or writes the line first
       and sends it home dirty (even seed). Reads after the B error see poison or the
       owner's last data, never the copy memory held before
   * - ``clean_shared_recall_uc``
     - The write of the owner's data fails before the timeout, and the owner answers the
       recall keeping the line UC (odd seed) or never answers it (even seed). It stays a
       sharer, the restore puts the line back poisoned, and after the owner drops its clean
       copy silently, reads see poison or the owner's data
   * - ``clean_shared_silent_recall``, ``clean_shared_recall_evicted``
     - The owner of a failed CleanShared write keeps its clean copy through the recall,
       silent (odd seed) or answering UC (even seed). It stays a sharer only, the LLC must
       hold the line dirty with every chunk poisoned, reads from other cores are served
       from the LLC, and a ReadUnique invalidates the owner and gets UD. The second test
       pushes the line out to memory instead, and reads must stay poisoned
   * - ``berr_clean_shared_owner``, ``berr_held_read_kinds``, ``berr_lines_random``
     - Failed CleanShared writes with the owner answering the recall at once, late, at or
       well after the timeout, or UC, writing back its copy, or writing the line, with reads before the
       B error, at the Comp and after the restore. Reads of every kind held behind a failed
       victim write. Several such lines failing at once in random rounds, with SLVERR and
       DECERR
   * - ``atomic_poison_chunks``
     - Atomics of every kind and both sizes on a dirty LLC line with one good chunk, on a
       line that memory answers with SLVERR, on a poisoned line Modified in a core, on LLC
       lines with two bits flipped in a chunk (dirty and clean), and on a line whose victim
       write fails while the atomic waits behind it. An atomic on a poisoned chunk returns
       the old value poisoned and writes nothing, one on a good chunk runs, a line read from
       memory that is not written is not allocated (backdoor), and dirty data that came
       home fills the LLC dirty
   * - ``io_write_order``
     - An I/O write of a random size and offset to a line in memory, in the LLC clean or
       dirty, Modified in a core, shared, or SD beside a sharer. In the cycle in which its
       CompDBIDResp arrives, a core sends ReadShared, ReadUnique, ExclLoad or PrefetchRead
       of the line, and its data must carry the written bytes
   * - ``io_write_poison``
     - I/O writes of 8 to 64 bytes whose WrData carries poison in some of the chunks they
       cover, to lines in the same six states. A later read sees exactly those chunks
       poisoned, beside the poison the line already had in chunks the write left alone
   * - ``perf_counters``
     - Every ``PERF`` counter after a scripted sequence. The LLC hits and misses are
       checked after each step against the outcome the specification gives the request
       (a forwarded read, a declined PrefetchRead and an Upgrade of a listed sharer among
       them), and the other counters against the flits, RetryAcks, Declineds and AXI
       transfers seen at the ports. The cycle counter advances by exactly the cycles between
       two reads, and a write to one counter clears it alone
   * - ``ras_same_cycle``
     - Flits without credit on all four inbound channels in the cycle of the first credit
       pulse, then unknown opcodes, nodes above 39, and strays with a bad size and a snoop,
       each group sent in one cycle on several channels. Every event is counted, the status
       bits are exactly the classes raised, and the monitor checks every log record read
   * - ``ras_controls``
     - ``irq`` against the enables of other classes and a byte write of ``RAS_IRQ_EN``, a
       W1C whose byte strobe is clear, writes to the read-only first record and log words
       without PSLVERR, and a log clear only by bit 31 with its strobe. Clearing status,
       log or one counter leaves the other two alone, and the next event after a log clear
       becomes the first record
   * - ``reset_regs_mid``
     - Every writable register holds a value other than its reset value and ``irq`` is
       high when a reset comes in mid-traffic. Afterwards every register, counter and log
       word reads its reset value, ``irq`` is low, and traffic runs again
   * - ``bi_late_owner``, ``clean_shared_late_owner``
     - A dirty owner answers its back-invalidation or a CleanShared's snoop after the
       timeout and then drops its copy. A later ReadNoSnp must return the owner's data or
       every chunk poisoned, never the older copy in memory. For the back-invalidation the
       first seed answers inside the data run and must read back the owner's data, with no
       other line of the set evicted and no later snoop of the owner. The second answers
       after it, must read back every chunk poisoned and is snooped again
   * - ``bi_late_reader_waits``, ``bi_late_clean_answer``, ``bi_silent_owner_fill``,
       ``bi_clean_owner_late_sharer``, ``bi_data_run_wbpend``
     - The owner of a timed-out back-invalidation in the data run. Its late data is taken
       while a ReadShared of the line waits, which then gets that data unpoisoned. A clean
       owner's late answer with dhome clear fills nothing and leaves the owner neither
       listed nor fenced. With no answer the line goes into the LLC dirty with every chunk
       poisoned, and a ReadUnique snoops the owner for its data and drops that copy. An owner that answers in
       time with dhome clear beside a late sharer is not fenced. Each job logs one
       ``BI_TIMEOUT``, no ``RSP_STRAY`` or ``DAT_STRAY`` comes from an answer taken in the
       data run, and ``UNCONTAINED`` is logged only for the poisoned fill. An owner that
       answered in the run is not snooped by a later ReadUnique, and no other line of its
       full set is evicted after its answer. An owner that
       has sent WriteBackDirty answers in the data run from its writeback buffer with wbpend
       set, and its writeback then completes without ``WB_UNLISTED``
   * - ``fence_bi_owner_lost``, ``fence_fwd_owner_lost``, ``fence_write_owner_lost``
     - A dirty owner is fenced while its back-invalidation waits, forwards UD to a requester
       that is fenced meanwhile, or sends its line home for a fenced agent's partial write,
       atomic or CleanShared. Later reads see the owner's data or poison
   * - ``fence_error_htid``
     - Nine requests of a fenced core and a fenced agent, two of them waiting in a line's
       chain, each end with an error completion that carries htid 0
   * - ``owner_debt_clean_answer``, ``owner_debt_random``
     - A clean owner answers in time while a sharer beside it answers after the timeout,
       directed and in random rounds. No core is fenced after more than a fence limit
   * - ``snoop_abort_credit``
     - SNP credit is held past the timeout of a ReadUnique with two sharers. Both snoops
       leave once credit returns, both sharers end without the line, and their answers are
       strays
   * - ``credit_wait_read``, ``credit_wait_comp``, ``credit_wait_dbid``
     - CompData, Comp and CompDBIDResp held for link credit past the tracker timeout. The
       line comes unpoisoned, the CompAck is still awaited, the written data reaches
       memory, and nothing is logged
   * - ``answer_race_read``, ``answer_race_wrdata``, ``answer_race_clean_shared``,
       ``answer_race_bi``
     - Memory reads, WrData, a CleanShared owner's answer and a back-invalidation answer
       drawn over delays around the timeout. Each either cancels its timeout or is closed
       by it, never both
   * - ``answer_race_snoop``
     - A CleanShared of a line Modified in a core and a ReadUnique of a line that a core
       holds SD beside a sharer. The owner sends its SnpResp (dhome, pdirty) and SnpData
       together 55 to 135 cycles after its snoop, against 2 ticks of 64 cycles. A round
       either takes all three flits with no ``TRK_TIMEOUT`` and the owner's data unpoisoned,
       or logs one ``TRK_TIMEOUT``, counts the SnpResp and both beats as strays and ends as
       for a silent owner: a ReadUnique is granted UD with zero data and every poison bit,
       and a CleanShared completes with DERR after memory gets every chunk poisoned
   * - ``snoop_credit_hold``, ``snoop_credit_hold_abort``
     - The mesh keeps the slice's only SNP credit for 300 to 800 cycles while a ReadUnique
       must snoop two sharers. Nothing times out, both sharers are invalidated and the
       requester gets UC or UD without poison. In the second test three cores share the line,
       the first one snooped answers long after the timeout, and the credit is kept for 1,500
       cycles after that snoop. Exactly one ``TRK_TIMEOUT`` is logged
   * - ``clean_shared_timeout_berr``, ``clean_shared_fenced_berr``
     - A CleanShared whose write to memory gets SLVERR after a second fault: the owner
       answered its SnpCleanShared only after the timeout, so the write carries every chunk
       poisoned, or the requester was fenced after the snoop left. The owner of the fenced
       request is recalled, and its Comp carries DERR and htid 0. The LLC then holds the
       line dirty with every chunk poisoned, or the owner's newer line, and a ReadNoSnp
       never returns memory's older line unpoisoned
   * - ``p0_wait_traffic``
     - Random traffic on two sets from many cores with memory answering within 30 cycles
       and a tracker timeout of 4 x 64 cycles. No timeout, late beat or poisoned read
   * - ``p0_wait_one_set``
     - Rounds of reads of 24 lines of one SF set, each line shared by three cores and then
       read by three more at once, with snoops answered at once and memory within 4 cycles.
       No tracker sends its next message more than one pass, an LLC data read, the
       completion and a memory read after its last answer (1,298 cycles)
   * - ``bi_timer_records``, ``bi_timer_lowered``
     - ``BI_TIMEOUT`` and ``UNCONTAINED`` records carry the entry alone in their info, and
       a ``BI_TIMEOUT`` lowered during a wait ends it at the next tick
   * - ``clean_shared_llc_b_timeout``, ``berr_buffer_write_data``
     - A CleanShared of a dirty LLC line whose B comes after the timeout completes DERR. A
       read held behind a failed I/O write gets the written data with every chunk poisoned,
       and so does the restored line
   * - ``atomic_contention_classes``
     - 32 cores keep four atomics each on one line, core c in QoS class c mod 4. Every
       atomic must complete within 3,000 cycles of its first REQ flit
   * - ``atomic_mix_*``
     - The same target with all cores in class 3, half in class 3 and half in class 0, one
       core in class 0, one core in class 3 and the rest in class 0, classes c mod 4 with
       one or two in flight, and a class drawn per request with ``QOS_SHARE`` and
       ``QOS_AGING`` at reset or at their extremes. In ``atomic_mix_two_classes`` the even
       and odd cores take two classes that the seed picks, so that seeds 1 to 5 cover the
       five pairs other than 3 and 0. In ``atomic_mix_same_class`` every core takes class
       seed mod 4. Random operations and sizes, and every CompData must fit a serial order
       of its chunk. The three mixes with ``QOS_AGING`` at 255 miss the target and are
       listed in ``dv/tests/known_issues.txt``
   * - ``late_pay_write``, ``late_pay_atomic``, ``late_pay_snp_data``, ``late_pay_snp_resp``,
       ``late_pay_owner_resp``
     - One answer held back across the tracker timeout (limit 2, ticks of 64 cycles): the
       WrData of an I/O write, the operand of an atomic, the SnpData of an owner that
       promised its data home, the SnpResp of one of two sharers, and the I answer with
       dhome clear of a silent owner. Every round starts at the same prescaler phase, a
       search finds the shortest delay that the timeout closes, and the sweep runs every
       delay from 12 below it to 24 above it. The node that answered late is never fenced,
       because its late answer pays what it owes
   * - ``late_pay_bi``, ``late_pay_bi_run``, ``late_pay_bi_data``
     - The same sweep for the back-invalidation of one of 16 lines that a core holds UD in
       a full SF set, with ``BI_TIMEOUT`` at 3. An answer in the job or in the entry's data
       run must read back the core's data, and one after the data run leaves the line
       poisoned. In ``late_pay_bi_data`` the SnpResp comes at once with dhome set and only
       the beats are late, across the end of the data run, where a beat that misses it
       poisons its half. Only a SnpResp after the run may be a stray, and exactly then the
       core is back in the SF and one other line of the set has been evicted
   * - ``bi_wbpend_data_run``
     - A core holds the 16 lines of an SF set in UD and writes back the line that a miss
       back-invalidates. The snoop reaches it in the entry's data run, and it answers from
       its writeback buffer with I, wbpend, dhome and pdirty and both SnpData beats. The
       WriteBackDirty then finds the core unlisted and completes without ``WB_UNLISTED``
   * - ``bi_race_sharer_run``, ``bi_race_owner_end``, ``bi_race_owner_end_sharer``,
       ``bi_race_wbpend_end``, ``bi_race_spread``
     - A back-invalidation answer swept one cycle at a time across the entry's data run and
       its close, while I/O agents keep reading other lines of the same SF set, so a pass of
       that set is in the pipeline in every cycle. A sharer that answers in the run is a
       stray that is not put back, and one that answers after it is a stray and goes back.
       An owner's answer taken at the close must leave nothing to reinstall.
       ``bi_race_spread`` has two sharers beside the owner, answering 6 cycles before and
       after it, and walks the three answers from the first firing to past the close. In
       every round every core that a ReadUnique finds listed must have been counted
       ``RSP_STRAY``, and the number of other lines evicted must be 1 when any core went back
       and 0 otherwise
   * - ``amo_mix_line``, ``amo_mix_set``
     - 32 cores and 8 I/O agents on one line, or on four lines of one set, for 50,000
       cycles: every far atomic at both sizes, reads, Upgrades, I/O writes, core stores and
       writebacks, and Evicts. The test replays each line in its order of acceptance at the
       REQ port and checks every atomic's old value, every read and every writeback against
       it, the completion order, and that no later snoop reaches a core ahead of the data of
       its own read
   * - ``atomic_own_line``
     - A core sends an atomic to a line that it holds Modified, clean unique, shared, SD
       beside a sharer, or SC beside a dirty owner. The requester is snooped like every
       other holder, ends without a copy, and the atomic runs on the newest data
   * - ``excl_monitor_clears``, ``excl_store_unlisted``, ``bi_victim_while_excl``
     - Every request that the ordering rules name clears another core's monitor, and a read
       granted SC does not. An ExclStore from a core that evicted its line is served as a
       ReadUnique without forwarding and gets CompData with EXOK. ExclStores sent while a
       back-invalidation of one of the lines runs all succeed
   * - ``wb_cross_upgrade``, ``io_write_vs_upgrade``
     - An Upgrade sent from 3 cycles before to 4 after a writeback of the SD owner, or to 2
       after a full I/O write of the line. The upgrader is granted UD, or gets CompData with
       the written data when the write goes first, and a stale writeback never fills the
       LLC beside its copy
   * - ``error_completion_opcodes``
     - Every opcode sent with a bad size or alignment, to another slice and from the wrong
       kind of node, and every undefined opcode, one at a time. Each gets its error
       completion with htid 0, one count in its class and one log record with the source,
       address, opcode and txnid. Requests that fail several checks name the first class in
       table order
   * - ``read_no_forward``
     - SnpSharedFwd answered without forwarding by a dirty owner alone or beside a sharer,
       by a clean owner and by a lone sharer that dropped the line. The slice sends the
       data itself. Dirty data sent home is granted SC, and once every copy has been
       dropped the next read is served SC from the LLC without a memory read. A line read
       from memory with no other core listed is granted UC
   * - ``wb_cross_dropped``
     - A dirty writeback sent while SnpSharedFwd, SnpUnique or SnpUniqueFwd waits in the
       core's queue. After the SnpSharedFwd the reader drops its copy, and the next read
       must come from the LLC without a memory read
   * - ``make_invalid_holders``, ``clean_shared_core``
     - MakeInvalid from a sharer, beside an M owner, a dirty LLC copy and an SD owner:
       every listed core is snooped, the requester too, nothing is written, and the next
       read comes from memory. CleanShared sent by cores beside M, SD and clean owners and
       a dirty LLC line: memory holds the data at the Comp and the owner stays listed
   * - ``io_strays``, ``read_nosnp_owner``
     - A CompAck from an I/O agent with a live htid and SnpData from an agent are strays,
       and the real answers still complete. ReadNoSnp beside clean, dirty and stale owners
       leaves the owner listed, also when it answers I
   * - ``unconfirmed_kept``
     - A line made unconfirmed by a sharer that answers after the timeout, then written back
       by its owner and read from the LLC beside the stale sharer. Neither clears the mark,
       so the reader's Upgrade is served as a ReadUnique with the dirty LLC data granted UD
   * - ``berr_newer_writeback``, ``berr_newer_upgrade``, ``berr_newer_io_write``
     - A newer write of a failed victim line before its B response (a sharer's upgrade and
       writeback, an upgrade still held UD, a full I/O write). The restore leaves the newer
       line in place
   * - ``berr_restore_fwd_miss``, ``berr_restore_replay_uc``, ``berr_two_restores``,
       ``berr_uc_silent_drop``, ``cmp_timeout_dirty_stream``
     - Restore passes that meet a late forwarding answer, a write queue held full, a pinned
       set or a second failed write, and reads of the failed line at every offset around
       the B response, also closed by the tracker timeout while the beats wait for DAT
       credit. No read gets a clean unique grant beside the failed write, each beat leaves
       once, and later reads see poison or the newer data
   * - ``berr_clean_shared_llc``, ``berr_clean_shared_write``, ``clean_shared_recall_kept``,
       ``clean_shared_recall_writeback``
     - A failed CleanShared write of a dirty LLC line with no owner, and of an owner's data
       when the owner writes back, evicts, keeps or later gives up its copy around the
       recall. The line stays dirty and poisoned in the LLC or comes from the owner
   * - ``clean_shared_half_data``, ``clean_shared_owner_half_data``,
       ``clean_shared_owner_timeout``
     - The owner of a CleanShared sends half its SnpData, or never answers. Memory gets the
       line with every missing chunk poisoned, the Comp carries DERR, and later reads see
       the owner's line or poison
   * - ``bi_data_uncounted_resp``, ``bi_half_data_uncounted_resp``,
       ``bi_reinstall_dirty_high``, ``sd_beside_clean_llc``
     - Back-invalidation data that comes with a SnpResp in an undefined state (whole, and
       half with ``UNCONTAINED`` logged once), two silent holders of which the higher is
       dirty, and an SD copy beside a clean LLC copy. The dirty data always reaches home
       and no clean core is made owner
   * - ``snp_data_timeout_clean``, ``snp_data_timeout_owner``
     - Sharers, and then the owner, of a line that a partial write or an atomic snoops
       answer long after the tracker timeout. Only the silent owner makes the home copy
       poisoned, and its late data is a stray
   * - ``stray_wrong_node_wb``, ``stray_wrong_node_io``, ``stray_wrong_node_amo``,
       ``stray_wrong_node_snp``
     - WrData, an atomic's operand and SnpData from a node other than the expected one,
       each ahead of the real data. Each is logged ``DAT_STRAY`` and only the real data is
       written
   * - ``grant_egress_late_resend``
     - A resend whose grant was reclaimed meets the PCrdGrant of the same node's second
       retry still waiting in RSP egress. The late resend is retried, and the second read
       takes the tracker held for its grant
   * - ``qos_aging_zero_load``
     - ``QOS_AGING`` written 0 keeps 1, and every class is served while class 3 alone
       would take every grant
   * - ``lat_llc_hit_ecc``, ``lat_llc_hit_behind_writeback``
     - The LLC-hit latency target with a single-bit error in the tag and in the data, and
       the latency of a read of the same bank 0 to 12 cycles behind a read whose corrected
       beat is written back
   * - ``llc_clean_ue_once``, ``llc_dirty_ue_demand``
     - An uncorrectable chunk of a clean line found by the scrubber while a read of it
       waits, and one of a dirty line found by a demand read. Each is counted and logged
       once
   * - ``dbuf_writer_mix``
     - Partial writes, atomics, dirty writebacks and LLC-hit reads together, so that memory
       returns and ALU results wait for the line buffer ports. A memory return waits at
       most 24 cycles at R
   * - ``link_reset_credit``
     - Every outbound credit at each of the first four edges after reset, all channels
       together and then staggered
   * - ``timeout_regs_open_wait``, ``timeout_regs_traffic``
     - ``TRK_TIMEOUT`` and ``BI_TIMEOUT`` rewritten while a SnpResp is held, and under
       traffic with late snoop answers. A wait follows either the setting in force at each
       tick or the one it started with, and prompt agents never time out
   * - ``reset_out_credit_low``
     - Every outbound credit pulsed in each cycle of a reset, once on an idle slice and once
       in mid-traffic. With a read and an I/O write waiting, nothing leaves until the mesh
       returns one credit per channel, and a credit returned in cycle p carries its flit in
       cycle p + 2 or later
   * - ``reset_apb_first_cycle``
     - An APB write of ``PF_THRESH``, ``QOS_AGING`` (0) and ``RAS_IRQ_EN``, a read of ``ID``
       and a write of a hole, each started in cycle 1, 2, 3 or 4 after ``rst_n`` rises, one
       per reset. Each completes with its usual PSLVERR and the writes take effect
   * - ``reset_apb_cut``
     - ``rst_n`` falls in the setup cycle or in the first or second access cycle of a write,
       with PSEL and PENABLE held high. PREADY stays low, the register reads its reset value,
       and the next write takes one wait state
   * - ``ras_w1c_same_cycle``
     - A stray CompAck sent from 16 cycles before to 10 cycles after the start of a W1C
       write of its ``RAS_STATUS`` bit, with the interrupt enabled. Every event shows as
       ``irq`` or as the bit still set, the bit stays set for every later send once it has
       stayed set once, and ``irq`` follows the bit
   * - ``credit_max_snp``
     - The mesh returns 20 SNP credits before any snoop is due. The slice sends 15 snoops
       and the other 5 only once credits come back
   * - ``reset_flit_channels``
     - A REQ, SNP or DAT flit in each of the first four cycles after ``rst_n`` rises, one
       per reset. The first two are ignored and the others are logged ``NO_CREDIT`` alone
   * - ``link_first_credit``
     - A flit on each inbound channel in the cycle after its first credit pulse is taken
       and logged in its own class, never ``NO_CREDIT``, and the first eight pulses of each
       channel come in eight consecutive cycles
   * - ``dbuf_stray_order``
     - Ten stray WrData beats in a row. The log keeps the first eight in arrival order and
       sets overflow, and all ten are counted
   * - ``sharedfwd_no_forward``
     - A dirty owner alone answers SnpSharedFwd with its whole line home. The requester gets
       SC from the home, the data stays dirty in the LLC and is read from there after the
       requester drops its copy, and a ReadUnique still snoops the requester. A lowest sharer
       that dropped the line beside another sharer leaves the read to memory, granted SC
   * - ``error_comp_resp``
     - Upgrade, ExclStore, the writebacks, Evict, CleanShared, MakeInvalid, both WriteNoSnp
       and an unknown opcode sent to another slice each get Comp with resp I, DERR and htid 0.
       A CleanShared answers resp I with OK, and with DERR when its write fails
   * - ``buf_record_fields``
     - Double bit errors in every line buffer word while an I/O write waits. Every
       ``BUF_UE`` record has address 0, node 0, a non-ALU read, the write's tracker as buffer
       and chunk bits set, and both beats are named
   * - ``uncontained_no_record``
     - Both SF tag copies of a way go bad, and then the LLC tag of a dirty line. Each time
       the array error and ``UNCONTAINED`` are counted and set their status bits, and the log
       and ``RAS_FIRST`` hold the array error's record alone

A flit without credit can be sent on the REQ channel under load, because requests wait in
the ingress buffer. The slice frees SNP, RSP and DAT entries as soon as a flit arrives, so
there ``no_credit_snp_rsp_dat`` sends the flit in the cycle of the first credit pulse,
before that credit may be used.

Backdoor
--------

Tests that inject array errors or look at the LLC state use the simulation arrays of the
RAM wrappers. Every hierarchical path into the slice is in one class in ``tb_top``, and
the package reaches it through ``vh_tb_arrays``, which knows the field layout. The line
address gives set PA[20:11] and tag PA[47:21].

.. list-table::
   :header-rows: 1

   * - Array
     - Word
     - Layout
   * - LLC tags
     - ``u_llt.g_tag_bank[way / 8].u_tag.mem[set]``
     - 36 bits per way, {check[6:0], dirty, valid, tag[26:0]}
   * - SF tags
     - ``u_sf.g_tag_bank[way / 8].u_tag_a.mem[set]`` and ``u_tag_b``
     - eight ways per word, the width divided evenly
   * - SF state
     - ``u_sf.g_state_bank[way / 4].u_state.mem[set]``
     - four ways per word
   * - LLC data
     - ``u_lld.g_bank[set % 4].u_ram.mem[{set[9:2], way, beat}]``
     - four 73-bit chunks per beat, {check[7:0], poison, data[63:0]}
   * - Line buffers, write-queue data, LLC RRIP state, SF PLRU state
     - ``u_dbuf.u_read.g_half[h].u_ram.mem``, ``u_mem.u_wq.u_wd.u_data.mem``,
       ``u_llt.u_rrip.mem``, ``u_sf.u_plru.mem``
     - not used: a test flips one bit in every word

A flipped bit anywhere in a way's field is a correctable error, and two flipped bits an
uncorrectable one. The SF tag layout inside a way is not used: the way of a line is found
by filling an empty set and seeing which field changed. With ``chk.llc_holder`` set, the
single-writer checker reads the LLC tags every cycle and fails when a line is dirty in the
LLC and in a core at once.

Unit tests
----------

Each unit test is a self-checking testbench in ``dv/unit/<unit>`` with its own model,
built and run by ``make test``.

.. list-table::
   :header-rows: 1

   * - Test
     - Scope
   * - ``unit_p0``
     - The P0 issue stage alone, with 64 trackers on a few sets, half of them on one set and
       ready again just as it frees. ``a_p0_turn`` must hold: the pool never lets another
       tracker pass a ready one twice. ``a_p0_wait`` must hold too: no pass waits more than
       the 734 cycles of the completion bound in P0 (the test measures 154)
   * - ``unit_trk``
     - Tracker with behavioral SF, LLC, snoop, data, memory and completion units:
       decision table, CAM, wait chains in acceptance order, pin lifetimes, replays,
       timeouts. A timer of its own takes each restart event alone (snoop job complete,
       data complete, memory read and write complete, CompData sent, CompAck, waiting on
       nothing outside) at every prescaler phase, and its timeout must come between
       (T - 1) x D + 1 and T x D cycles after the event, reaching both ends, and not at
       all in the first window when the same answer comes again in its last cycle. An
       answer to a waiting timeout must cancel it, and an event for another entry must not
       restart the count. Under traffic, no timeout of the tracker may come sooner than
       (T - 1) x D + 1 cycles after the last answer at its ports. A silent core answers its
       timed-out snoop 3,000 cycles late, and the tracker must not come back before that,
       then snoops the core four more times, the last time with the same htid. Some jobs
       report a fenced owner, and the tracker must close its buffer at once without a
       timeout and send its CompData poisoned. The SF model keeps the unconfirmed mark that
       the tracker writes and returns it at lookup
   * - ``unit_sf``
     - Allocation, victim choice and pins, reads of a row in the cycle it is written,
       back-invalidation buffer, its timeout (also several entries on one tick, each
       counted and logged), the reinstall pass with the set idle and its free bound, the
       state it writes with and without dirty data home, a silent owner that sent nothing
       kept as owner beside its poisoned fill with one ``BI_TIMEOUT``, a silent owner whose
       late SnpResp and data come in its data run filled and not put back, its backoff with
       every way pinned, the close of a line buffer missing data, data taken home without a
       counted SnpResp (whole, and half with the close logged ``UNCONTAINED``), clean data
       sent home, the generation of a timed-out job never used again for its silent core
       however many ticks pass, a victim that misses the silent core taking a generation
       that it owes on every entry, and one that lists it replaying until it answers, ECC correction and recovery, and the
       unconfirmed mark written with the state word, returned at lookup and set by every
       reinstall, and a fenced sharer left out of a reinstall while the other silent sharer
       goes back
   * - ``unit_llt``
     - RRIP, allocation, dirty merge, ECC, the dirty compare for an SF reinstall
   * - ``unit_lld``
     - Bank queues, victim read before fill, bookings on the shared return bus, ECC,
       write-back of corrected beats and its drop when a fill writes the row first, a
       demand read rewriting a bad chunk of a dirty line poisoned, a bad clean beat reported
       once whichever of the scrubber and a demand read finds it first, bad beats of dirty
       lines found by the scrubber and by back-to-back demand reads of one bank each written
       back, counted and logged once, a second read of a beat whose write-back is still
       waiting reporting nothing, and a scrub pass of 16 ways ending within its bound while
       reads keep every start cycle busy
   * - ``unit_snp``
     - Fan-out, response collection, aborts, strays and WriteBack-pending counts against a
       job-level model, and quiet outputs in reset and at the first edge after it. Cores of
       aborted tracker jobs answer late, the slot stays owed until they have, and one slot
       is started four more times after a silent core, the last time with its htid. Two
       fences during random traffic check that no snoop leaves for a fenced core, that the
       engine answers for it in running and new jobs (a fenced owner kept listed, reported
       lost with dhome set and logged ``FENCED_OWNER`` with the line of its tracker or
       entry, any other core dropped), and that a SnpResp from it afterwards is a stray.
       Late answers with wbpend are strays and never counted. After the drain a directed
       data run checks that the silent owner's answer with wbpend counts once and is no
       stray, while the same answer from another core, with another generation or after
       the run is a stray and counts nothing
   * - ``unit_mem``
     - AXI read slots and write queue, holds on unacknowledged writes, B-error serve with
       exactly one dirty owner (a reader granted UC or the LLC restore), R event addresses,
       every R beat delivered or logged late exactly once with its own fields, beats of a
       timed-out read dropped from the return queue or from R, reset under traffic
   * - ``unit_dbuf``
     - Line buffers and the completion generator: both write ports, strobes and poison
       merging, strays (beats from a node other than the arm's included), closes of WrData,
       SnpData and memory fills, late memory beats and the fields of their records, a read
       held behind its queued memory beat, and stale drops counted while strays arrive every
       cycle. The worst mix for the shared memory and ALU write slot runs LLC returns and
       inbound beats in every cycle with memory beats and ALU results waiting, once with the
       fills bound to one half so that the LLC hold is needed, with LLC returns 4 cycles
       after their start as in the slice. In a burst of strays and late memory beats, and in
       a sweep that brings a read with a correctable and an uncorrectable chunk, a stray and
       a late beat into one cycle, every event offered to the log must be the one that the
       queue rule gives, in the order of the specification, with an event that finds eight
       waiting only counted
   * - ``unit_cmp``
     - Completion generator alone: timeout closes of streamed memory reads, with nothing,
       beat 0 or both beats already sent, the close taken in the first cycle the tracker
       can hand it over and later, under egress backpressure. Every beat of a line must
       leave once with its header, memory's data or a zero beat with every poison bit set,
       and the tracker must get exactly one sent report per line. A close after a whole
       streamed line of the tracker's previous request, and one whose header comes in the
       same cycle, send the whole line
   * - ``unit_ing``
     - Ingress and egress: link credits before and after initialization, the request
       filter and its classes, the source and opcode checks of RSP and DAT flits and the
       SnpResp state check with their log records, a flit without credit on each channel, several events of one class in
       one cycle, reset in mid-traffic
   * - ``unit_amo``
     - Every atomic operation and size at boundary values against an independent model, and
       40 operations on different trackers posted on consecutive cycles, with and without
       competing writes and reads on the line buffer ports
   * - ``unit_arb``
     - Accept, retry, grant order, decline, reclaim and late grants, one requester
       holding up to 32 grants of a class, each resent in time, with none reclaimed, and
       the shares and ``QOS_AGING`` written 40 times under traffic
   * - ``unit_excl``
     - Exclusive monitors against reference monitors, with the P4 bypass
   * - ``unit_regs``
     - Register file with the RAS unit: reset values, strobes, PSLVERR, counters, status,
       interrupt, first-event record, log and overflow, scrubber requests, and the floors
       of ``QOS_AGING``, ``GRANT_RECLAIM`` and ``BI_TIMEOUT`` under full and partial writes
   * - ``unit_ras``
     - Register file with the RAS unit at a clear and at the counter limits. A clear of
       ``ERR_CNT``, of ``PERF`` and of the full log is swept against one event from 6
       cycles before to 6 cycles after its first access cycle. From that cycle on the event
       must count after the clear (or be kept as the first and only log entry, with
       overflow clear), earlier it may land on either side but never on the cleared side
       after a later one was kept, and an event in every step of the sweep must count the
       sum of the single ones. Ten sources then raise every class and 64 trackers stay busy
       for 67,108,870 cycles, so ``PERF`` tracker busy cycles wraps once. Every counter
       must read its exact count, and ``ERR_CNT[c]`` again after one cycle in which c mod 11
       sources raise class c

Assertions
----------

Bound SystemVerilog checkers sit beside every unit (``rtl/chk``) and are on in every
simulation. They cover every valid/ready handshake and FIFO, the link-credit counters,
AXI stability and the outstanding limits, the tracker invariants (one owner per line,
chain order, no reuse of a live entry, set interlock, a lifetime within the completion
bound for the tracker's place in its chain), pinned ways never chosen as
victims, inbound beats taken into a line buffer only with the generation of its arm, and at
most one write per line-buffer port per cycle. Two of them check bounds
of the specification in every test: a queued retry whose class has room sees at most
``QOS_AGING`` grants go to younger retries, and a scrub access whose wait has run out
gets its bank cycle within 8 more cycles.

A bind connection names a signal inside the target module, and if that signal is renamed
the connection would quietly become an implicit net. Every checker file therefore sets
```default_nettype none`` around its module and bind, which Verilator applies at the bind
in the test builds and in ``make lint``. slang takes the net type of the target module
instead, so its checker lint reads ``rtl/chk/vh_nettype.vh`` and the whole design as one
compilation unit under ``none``. The RTL has no implicit nets. With ``link`` renamed to
``cam_link`` in ``vh_trk_cam.v`` in a copy of the tree, ``make lint`` stopped at the
Verilator checker lint on the bind connection of ``rtl/chk/vh_trk_cam_chk.sv`` with
``Signal definition not found, and implicit disabled with `default_nettype``, and
``make lint-slang`` with ``use of undeclared identifier 'link'``.

Formal proofs
-------------

The proofs sit in ``dv/formal``, one SymbiYosys file per unit and a small wrapper beside
it. Each wrapper instantiates the unit with its ports connected by name, drives it from
an environment written as assumptions (a legal sender, a mesh with a fixed number of
buffers, a tracker that allocates only free entries, the set interlock), and checks it
against a reference model of its own. The properties are immediate assertions, and a few
of them are helper invariants on the unit's state that make the induction go through.
``make formal`` runs every task through ``scripts/run_formal.py``, prints one row per
property and task with its mode, depth and result, and fails unless every row passes. An
undecided induction, a timeout, a missing tool or a crash is a failure.

Where the unit has parameters we prove it at small sizes, and otherwise at full size.
Mode prove is k-induction with the depth given, or PDR (``abc pdr``), which needs no
depth. Every proof is unbounded.

``vh_arb_owed`` has no parameters, but its requester and class counts come from the size
macros. ``dv/formal/vh_arb_owed_sizes.vh`` sets three requesters and two classes and is
read ahead of the RTL as one compilation unit (``--single-unit``), so the include guard
keeps the smaller values. Three requesters are the fewest at which the round robin both
skips a requester without a count and wraps past the last node, and two classes show
that the rows stay apart. The owed-grant wrapper sets a queue of 4 entries, and the
overflow counts keep their 8-bit field (up to 256 owed).

``vh_arb`` takes its grant slot count and owed queue depth as parameters (32 and 128 by
default), and its wrapper sets 4 slots and a 4-entry queue. ``dv/formal/vh_arb_sizes.vh``
sets 8 trackers and 2 requesters, and 4-bit share fields, because the class accounting
needs the share field one bit wider than the tracker index. The shares then still reach
past the tracker count, so the pool of one tracker is covered. ``QOS_AGING`` keeps its 8-bit
field and the reclaim timer is cut to 4 bits. The shares and ``QOS_AGING`` are free inputs
that may change in any cycle, with ``QOS_AGING`` anywhere from 1 to 255.

.. list-table::
   :header-rows: 1
   :widths: 18 42 22 18

   * - Unit
     - Proved
     - Size
     - Mode and depth
   * - ``vh_fifo``
     - Every word pushed comes out once and in order, the level follows the handshakes
       and never passes the depth, ready and valid follow the level
     - 3-bit words, depth 3 and 4
     - prove, induction 6
   * - ``vh_rr_arb``
     - At most one grant, to a requester that asks. A requester that keeps asking is
       passed over by at most N - 1 taken grants
     - N = 3, 4 and 5
     - prove, induction 4
   * - ``vh_dbuf_read``
     - Each copy of the line buffer read address equals the address of the port that
       the read arbiter grants, or the LLC address when none is granted, and the read
       port's copy of the arbiter mask equals the arbiter's own
     - full size, no writes
     - prove, induction 4
   * - ``vh_ing_crd``
     - A flit sent on a credit is always taken and one sent without is dropped. The
       credits owed, on the wire, held by the sender and in use add up to 8 after
       initialization and 0 before it
     - full size
     - prove, induction 4
   * - ``vh_egr_chan``
     - Every flit taken leaves exactly once, a cycle later and unchanged. The counter,
       the output register and the mesh's free and busy buffers add up to the mesh's
       buffer count, so the mesh never overruns
     - 3-bit flits, mesh with 15 and with 3 buffers
     - prove, induction 4
   * - ``vh_excl``
     - The P3 answer for any one requester equals a reference monitor that every P4
       command ahead of the op has updated, and it is never set for a node without a
       monitor or without an op
     - full size (40 monitors)
     - prove, induction 5
   * - ``vh_trk_cam``
     - One owner per line, a waiting tracker always has an owner on its line, the match
       output, and wake-ups go to waiting trackers in acceptance order
     - 64 entries with 6 in use, lines that differ in one bit
     - prove, induction 2
   * - ``vh_arb_owed``
     - A queued retry is granted to its requester before every younger queued retry of
       its class, and no retry joins the queue while overflow waits. Overflow grants go
       round robin by node from the last one, and a retry that goes to overflow is granted
       within Q + nR grants of its class, where Q is the number of queued retries of the
       class at the retry, n what its requester then owes in overflow (this retry
       included) and R the number of requesters
     - 3 requesters, 2 classes, 4-entry queue
     - prove, induction 2
   * - ``vh_arb``
     - While a queued retry waits and its class has room, at most ``QOS_AGING`` grants go
       to younger retries. The shares and ``QOS_AGING`` change freely, and the count
       restarts in the cycle after a change, with the new ``QOS_AGING``
     - 8 trackers, 2 requesters, 4 grant slots, 4-entry owed queue
     - prove, induction 2
   * - ``vh_secded_beat_enc`` and ``_dec``
     - Every single flipped bit of the 292-bit beat is corrected and flagged correctable
       in its chunk. Two flips in one chunk are flagged uncorrectable and not correctable,
       and two flips in different chunks are both corrected. Data and poison come back
       unchanged wherever no chunk holds two flips
     - full size, one task per chunk and per pair of chunks
     - prove, PDR

The tracker CAM has 64 entries and 37-bit lines whatever its use. The wrapper uses six
of them and shows that the others stay idle. The chain structure is written out as helper
invariants over the six: a link joins two owning trackers of one line from the older to
the younger and skips none of that line, every waiting tracker has exactly one link in,
each line has one tail, and the owner of a line is its oldest tracker. The acceptance
order is kept as in ``vh_trk_cam_chk`` (older when it owned the line as the younger one was
accepted), and it is irreflexive, antisymmetric and transitive on each line. With these the
induction closes at depth 2. The two watched trackers are inputs that an assumption holds
fixed, not registers that only load their own value, because ``prep`` and ``opt`` replace
such a register by an undefined value and the watched pair would then be free in every
cycle.

The wrapper keeps a count beside every queue entry of the grants to younger retries sent
while the entry's class had room, and moves the counts up with their entries. It restarts
them from its own copy of the register values of the cycle before, not from the arbiter's
change signal, so an arbiter that restarted its ages in every cycle would not pass the bound
unnoticed.

The grant-order proof of ``vh_arb`` needs the arbiter's bookkeeping as helper invariants:
every tracker is free, held for a grant, on its way to the tracker unit or busy there,
exactly one of these, and counts against the class it was given to. A cycle after reset the
settings in use are those the registers held a cycle before, the room flags and the pool
size match the class counts under them, and the owed queue stays within its depth. The
pool can hold more than its size after a share change, until enough trackers free. One
fact ties the order to the ages: the count of every queued retry is at most the aging
count of its class (``a_arb_passed``). A grant that passes a retry over also counts towards
its class, whose count is not restarted while the retry waits, and an aged class with room
is never passed over, so the count of a retry stops at ``QOS_AGING``.

The owed-grant wrapper watches any one retry that the unit counts (a retry past 256 owed
in overflow is not counted, as the specification allows). For a queued retry it keeps
its place in the queue, and for one in overflow the units its requester owes up to
it, the other overflow grants since that requester's last one, and how many more grants of
its class it may wait for. The helper invariants tie these to the queue slot, the overflow
count and the round-robin pointer, and with them the induction closes at depth 2. The
script maps the queue rows to flip-flops (``memory_map``), because with the rows as an SMT
array the induction step does not finish within the timeout.

Each wrapper was run by hand against a seeded fault in the unit (a wrong ready, an arbiter
mask that keeps the last winner, one credit too few, an output valid taken without its
credit, a missing term of the exclusive answer, the chain tail taken from any matching
entry, a decoder that never flags uncorrectable, an overflow search that starts at the last
requester granted, retries that join the queue while overflow waits), and each proof failed
with a trace. The two owed-grant faults and the chain tail fail in the induction step, the
last on ``a_cam_wait_new`` (and on ``a_cam_link_next`` and ``a_cam_one_pred`` with four
trackers in use). These seeded faults are not in ``make mutants``.

The README gives the time of ``make formal``. Each SymbiYosys file sets its own timeout
(300 s, 600 s for the CAM and 900 s for the arbiter), which leaves room for a loaded
machine. The exclusive monitors close at depth 5 and
the CAM at depth 2, so the files use those depths. Other engines, tried by hand on two
cores, were slower on every task:

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Task
     - In use
     - bitwuzla, depth 1
     - yices
   * - SECDED, chunks 0 and 1
     - 12.5 s (PDR)
     - 16.3 s
     - 34.5 s (depth 1)
   * - SECDED, chunk 0
     - 16.0 s (PDR)
     - 82.2 s
     - stopped unfinished
   * - ``vh_excl``, depth 10
     - 28.5 s (bitwuzla)
     -
     - 30.6 s
   * - ``vh_trk_cam``, depth 3
     - 21.5 s (bitwuzla)
     -
     - 119.6 s

PDR gives no verdict on the exclusive monitor wrapper.

These are not proved:

- the grant order at full size (64 trackers, 40 requesters, 32 grant slots, 128-entry
  queue), and the wait of a retry while its class has no room, which the bound does not
  count (a class with share 0 when the shares add up to 63 or more, for example);
- anything above a single unit. The pipeline and the message protocol are covered by the
  rumur models below, not by proofs of the RTL;
- the SECDED pair has no bound checker, because it is combinational and has no handshake.

Every other formal property has a concurrent twin in ``rtl/chk`` that runs in every
simulation binding it: the FIFO order and level (``vh_fifo_chk``), the egress flit and
credit steps (``vh_egr_chk``), the inbound credit sums (``vh_ing_chk``, per channel with
the REQ buffer counted), the arbiter's single grant and bounded wait (``vh_rr_arb_chk``)
and the exclusive answer (``vh_excl_chk``). The tracker CAM's seven properties sit in
``vh_trk_cam_chk`` under the same names, with the watched pair widened to every pair of
trackers and the acceptance order kept as a 64 by 64 matrix. ``vh_arb_owed_chk`` holds
the order of the owed-grant proof at full size as a check of every pick (the oldest entry
of its class and of every aged class with room), the overflow turns and the round robin. ``vh_trk_cam_chk``
also asserts what the CAM proof assumes of the trackers (``a_env_alloc_free`` and
``a_env_leave_owner``), and the chain invariants of the CAM induction for every tracker
(all of them but the transitivity of the order, left out to keep the checker to loops
over pairs of trackers). The grant order and its invariant sit in ``vh_arb_chk``
(``a_grant_order``, ``a_arb_passed_age`` and ``a_arb_slot_class``), over a model of the
retry queue, from the first cycle after reset, with the count
restarted and the settings taken up as in the proof (``a_settings_taken`` and
``a_ages_cleared``). ``a_room_flags``, ``a_class_sum``, ``a_conserve`` and ``a_free_count``
stand for the bookkeeping part. ``unit_trk`` and ``unit_arb`` run them, and so does every
top-level test. In copies of the tree, a link that ignores a leaving tail made
``unit_trk`` fail on ``a_cam_wait_new``, the overflow search that starts at the last
requester granted made ``unit_arb`` fail on ``a_owed_over_order``.

Protocol models
---------------

``make model`` runs three Murphi models under rumur, outside CI, with as many checker
threads as ``JOBS``. The message model has one home, three caches and one line, with retry
and credit grants, back-invalidation, writebacks and evicts crossing snoops, forwarding
with its fallback, upgrades from a lost copy and the exclusive pair. A message that a state
does not expect is an error. The pipeline model steps the directory pipeline cycle by cycle
with its set interlock, pinned ways, chains, back-invalidation buffer, write-queue holds
and DAT egress. Both check single writer or many readers, data values, per-line order and
deadlock. The message model also checks that no core holds UC, UD or SD beside a valid
LLC copy, clean or dirty, which the specification states as a rule of the protocol. The
QoS model holds the retry queue and the credit grants on their own, described below.

The message and pipeline models also cover these rules:

- Retries are recorded in a class queue of one entry, and a retry that finds the queue full
  or any overflow waiting adds to its requester's overflow count. The queue is granted
  first. Two requests in flight are enough to fill the queue and overflow. The model grants
  from overflow to any requester with a count, because the order by node number would break
  the symmetry of the caches, so the round-robin order itself is not checked.
- Back-invalidation snoops can be lost, several of one entry at once. When every snoop
  still unanswered was lost or is late, the entry times out, puts those cores back into
  the SF through its own reinstall pass and then retires. The reinstall lists them as
  sharers with no owner when a snoopee sent dirty data home or promised it, or the LLC
  holds the line dirty. Otherwise the evicted line's owner, when it is among them, is the
  owner again in its old state (U or O), and without it they are all sharers.
- A back-invalidation snoop can also be late, reaching its core only after the entry's
  timeout. For a late owner the entry runs its timer once more, takes the owner's SnpResp
  and SnpData in that data run and does not put the owner back. A wbpend answer taken
  there counts for the core's crossing writeback, as one taken in the job does. The late
  answer of any other core is a stray. When it comes in the data run without wbpend, that
  core is not put back, and otherwise it goes back as a sharer.
- A tracker snoop can be answered after the tracker timeout, once per run, by a core with
  an Upgrade or ExclStore outstanding that gave up its copy without data. The core stays
  listed, its SnpResp is a stray, and the line is marked unconfirmed. The mark
  clears when a later request snoops every listed core but its requester and hears from
  all of them, when the line leaves the SF, and it is set by a back-invalidation reinstall.
  While it is set, an Upgrade or ExclStore from a listed core is served as ReadUnique, and
  an upgrading owner is snooped too.
- The pipeline model has an I/O ReadNoSnp (SnpOnce to an owner, else the LLC, else memory),
  whose CompData waits in an in-order DAT egress queue with core CompData from the LLC and
  memory. CompData forwarded by a snoopee goes to the requester directly. A tracker hands
  its line on once its completion has left egress, and a checker fails when a completion
  reaches the mesh before that of a request to the line accepted earlier.
- In the message model one LLC victim write per run fails with a B error. Its data waits in
  the write queue, a read from memory waits for the B response and then gets the failed
  line (poisoned in the slice, so the model counts it as current), and a read granted UC
  takes it dirty. Otherwise the restore pass puts it back into the LLC dirty, unless the
  LLC holds the line dirty or the SF names an owner. A core made the owner while the write
  is queued is granted UD. A cache that holds no copy can send CleanShared, whose memory
  write of the owner's data can be the one that fails. After its B response the
  CleanShared sends SnpUnique to the owner it left in UC, puts any dirty data that comes
  home into the LLC and completes with DERR, and the restore runs after it.
- The WrData of a WriteBackDirty, or the SnpData that a tracker's snoopee promised home,
  can come after the tracker timeout, once per run. The writeback's line goes into the LLC
  dirty with every chunk poisoned when the SF still names its writer as owner, and nothing
  is written otherwise. The snooping request takes a line with every chunk poisoned, as
  dirty data. The model counts such a line as current because a reader sees the poison,
  and the beats that come later are strays. Where the writeback writes its poisoned line,
  the assertion "poison on a line whose good copy survives" checks that no core holds the
  line unique or dirty, the LLC holds no copy and memory is stale. Clean copies beside a
  dirty owner do not count, because their holders may drop them silently.
- At each timeout the home records what every node still owes: the late SnpResp of a
  tracker or back-invalidation snoop, the SnpData promised home or owed by a late owner,
  and the WrData of a timed out writeback. A stray SnpResp, SnpData or WrData pays its
  debt, and the tracker is not given out again while a node owes it. Since the fence clock
  of a node runs while the home holds a debt of it, the invariant "no node is fenced while
  it owes nothing" holds every recorded debt to a flit that the node still has to send.
  The invariant "every legal wbpend race is accepted" requires a wbpend count for every
  writeback, clean writeback or Evict from a core that the SF does not list, from the end
  of the back-invalidation until the lookup of the request.

The QoS model (``model/vh_qos.m``) has four requesters, two trackers and a retry queue of
three entries, so that retries also overflow. Each request draws its class, and every
setting with each ``QOS_SHARE`` field 0 or 1 and ``QOS_AGING`` 1 or 2 is a start state, so
the pool holds two trackers, one, or the single tracker kept when the shares add up to two
or more. At most one grant may be outstanding (``GRANT_MAX``), which is half the trackers as
32 is of 64. Acceptance, room, the pool, the aging counts and the grant order follow the
specification. A request is accepted only while its class has room beyond the grants owed,
counted per class as its queued retries plus its overflow counts, and each queued retry
counts the grants that go to younger retries while its class has room.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Property
     - What it checks
   * - "a retry is passed by at most QOS_AGING younger ones"
     - The grant order bound for every queued retry
   * - "every retried request is recorded once"
     - Each retried request is either in the queue or has an overflow count, never both
   * - "trackers are never overcommitted"
     - Trackers held by accepted requests and by grants never exceed the two trackers
   * - "no more grants are outstanding than the limit"
     - Grants sent and not yet used never exceed ``GRANT_MAX``
   * - "a new request never takes a tracker that an owed grant could use"
     - An acceptance never lowers the number of owed grants that the share room and the
       free pool trackers can still take

Rumur's own deadlock check also fails a run in which every requester waits for a grant
that never comes. A liveness property that each retried request can still be granted,
which would also catch one retry stuck while other requesters keep running, took a run with
five requesters to 414 s, so the model has none. Three cover properties
fail the run when a retry never overflows, a grant is never held back by the limit, or no
retry is ever passed twice at ``QOS_AGING`` 2.

We count the room that an owed grant could use from the shares and the pool, not from the
free trackers. When the shares add up to more than the trackers, a class below its share
can find no tracker free, and the specification lets it wait for other classes to free
theirs. The property would fail on that case if it counted free trackers, so it leaves it
out.

Aging counts stop at 2, which decides as 255 does because no larger ``QOS_AGING`` is
modeled. The overflow is granted to any requester with a count whose class has room, as in
the message model, so the turns between classes and the round robin by node are not
checked. The settings do not change during a run. Each step of the model is one event, so
the single response per cycle and the two free trackers needed for a grant beside an
acceptance in one cycle are not modeled. Trackers held back by debts, ``GRANT_RECLAIM``,
credited requests and PrefetchRead decline are left out as well. The bound needs retries
queued behind busy trackers while younger ones pass them, so the message model, with two
requests in flight, could not reach it.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Time (2 threads)
     - Result
   * - message (``model/vh_msg.m``)
     - 4,839,406
     - 130 s
     - no error
   * - pipeline (``model/vh_pipe.m``)
     - 1,923,988
     - 35 s
     - no error
   * - QoS (``model/vh_qos.m``)
     - 944,375
     - 21 s
     - no error

The figures come from one run of ``scripts/run_models.py`` with two threads on the 8-core
machine, beside test runs that kept the load average near 8. The state counts of the
counterexamples below come from single runs on two threads. They change from run to run,
because the threads share the search, and a run can stop on a different first error.

The grant limit, the room rule and the aging bound each fail on a copy of the QoS model
with one rule weakened.

.. list-table::
   :header-rows: 1
   :widths: 34 38 28

   * - Copy
     - Fails
     - After
   * - ``ACCEPT_NEEDS_ROOM_BEYOND_OWED`` false (accepts whenever a tracker is free)
     - "a new request never takes a tracker that an owed grant could use"
     - 7,320 states
   * - ``GRANTS_LIMITED`` false
     - "no more grants are outstanding than the limit"
     - 37,620 states
   * - ``AGED_BY_AGE`` false
     - "a retry is passed by at most QOS_AGING younger ones"
     - 57,423 states
   * - ``AGING_COUNTS_EVERY_CLASS`` false
     - "a retry is passed by at most QOS_AGING younger ones"
     - 46,767 states

In the first copy every share is 0, so the pool holds both trackers. Two class 0 requests
take them and a third is retried and queued. One tracker frees, and a new class 0 request
takes it ahead of the queued retry. In the second copy two requests are queued behind both
trackers, both trackers free, and the two retries are granted one after the other.
A copy that retries a request whenever its class is owed a grant, or for the pool whenever
any class is, passes every property (943,995 states). So the room property catches only an
acceptance that is too eager, not one that retries more than it must.

A sharer that answers I without wbpend in a back-invalidation data run is left out of the
reinstall (``DATA_RUN_DROPS_SHARER``). With the constant set to false, the core goes back
as a sharer, and the message model finds no error in 4,837,472 states, against
4,839,406 with the rule. No invariant depends on the rule, because a listed core that holds
nothing only costs a snoop, and the SF stays a superset of the caches either way.

Before the reinstall rule was changed, the message model failed "memory is current when
nothing is dirty". Core 1 holds the line in M and core 2 gets it by forwarding, so core 1
is SD and core 2 SC. An SF eviction back-invalidates both, core 1 sends its dirty data
home and the snoop to core 2 is lost. At the timeout core 2 was reinstalled as owner in
U, alone, while the entry put the dirty data into the LLC. A ReadUnique from core 0 then
found core 2 as the one other holder and sent it SnpUniqueFwd. Core 2 forwarded its
clean copy as UC, the dirty LLC copy was dropped, and memory was stale with no dirty copy
anywhere. ``bi_timeout_dirty_home`` replays this sequence at the top level. With the
present owner rule below, a silent sharer is never made owner, so setting
``REINSTALL_SHARED_BESIDE_LLC`` to false alone finds no error in the full 4,606,422 states.
With ``REINSTALL_KEEPS_OWNER`` also false, the model fails "snoop filter owner matches a
unique or dirty copy" first, after 21,298 states, as the earlier owner rule below does.

A first candidate for the dirty-data rule reinstalled as sharers only when the LLC held
the line or the entry had received snoop data. It fails the same invariant when the
timeout and the reinstall fall between a SnpResp with dhome and its SnpData, because the
data then reaches the LLC after core 2 has been made owner. The run that found it lost
snoops only while no request was in flight (1,066,285 states, 45 s on one thread). The
rule in the specification therefore also counts data that was promised, and the model
follows it. In the model before late back-invalidation snoops, this first candidate, run
with the earlier owner rule, failed "snoop filter owner matches a unique or dirty copy"
first (102,815 states), so its own sequence has not been rechecked since.

An earlier rule made one of the silent cores the owner (the lowest-numbered in the RTL,
any of them in the model), in U when alone and in O otherwise. With two snoops of one
entry lost, the message model fails "snoop filter owner matches a unique or dirty copy"
after 52,587 states (1 s), or the assertion "read from the listed owner" after 112,623.
Core 1 holds the line in M and core 2 gets it by forwarding, so core 1 is SD and core 2
SC. An SF eviction back-invalidates both and both snoops are lost. The reinstall makes
core 2 the owner in O, and once the entry retires the SF names core 2 while core 1 holds
the dirty copy. A later read is forwarded by core 2, the line becomes S, and core 1 can
then upgrade its dirty copy to a clean UC. The model now remembers the owner and state of
the evicted line, and the constant ``REINSTALL_KEEPS_OWNER`` set to false brings the
earlier rule back. ``bi_timeout_dirty_owner`` replays the sequence at the top level.

With the constant ``OWNER_DIRTY_BESIDE_WRITE`` set to false, an Upgrade beside the failing
write is granted UC as before, and the message model fails "memory is current when nothing
is dirty" after 173,523 states (3 s on two threads). Core 1 holds the line SC beside a
dirty LLC copy, and the LLC evicts it into a write that will fail. Core 1 upgrades and is
granted UC, the B error comes back, and the restore pass finds core 1 as the owner and
writes nothing. Core 1 then holds the only current copy clean and could drop it silently.
``berr_upgrade_owner_dirty`` checks the UD grant at the top level.

With ``UNCONFIRMED_UPGRADE_AS_UNIQUE`` set to false, a listed core's Upgrade is taken on
trust as before. The message model then fails after 116,076 states (2 s on two threads)
with "Comp for an upgrade whose copy was lost", through a late back-invalidation snoop.
Core 1 holds the line SC, and the snoop filter evicts it. The SnpCleanInvalid to core 1 is
late, core 1 sends ExclStore, the entry times out and core 1 then drops its copy on the
snoop. Its SnpResp is a stray, the reinstall lists core 1 again, and its ExclStore is
served as an upgrade with a Comp for a copy it no longer has. In the model before late
back-invalidation snoops, the same constant failed "memory is current when nothing is
dirty" after 133,491 states, through the late tracker answer. Core 1 holds the line in M
and core 2 reads it by forwarding, so core 1 is SD and core 2 SC, and both send Upgrade.
Core 2 goes first, core 1 drops its copy on the SnpMakeInvalid but answers after the
timeout and stays listed, and core 2 is granted UD, because the line was O. Core 1's
Upgrade then finds itself listed, core 2 is invalidated by SnpMakeInvalid without sending
data, and the only dirty copy is lost.

With ``CLEAN_SHARED_RECALLS_OWNER`` set to false, a CleanShared whose write fails
completes at once and leaves its owner listed, and the message model fails "memory is
current when nothing is dirty" after 37,489 states (1 s on two threads). Core 1 reads the
line, is granted UC and writes it. Core 0 sends CleanShared, core 1 answers SnpCleanShared
with UC and sends its data home, and the memory write of that data fails. The CleanShared
completes with DERR, and the restore pass finds core 1 as the owner and writes nothing, so
memory is stale while no copy is dirty. ``berr_clean_shared_drop`` checks the recall at
the top level.

The message model is cut down to one line, one tracker and one back-invalidation entry,
with at most two requests in flight (the third cache only holds and answers). It leaves
out I/O requests (a cache without the line sends CleanShared in their place), atomics,
MakeInvalid, prefetch decline, QoS classes, timeouts other than the back-invalidation one,
the late tracker snoop answer and the SnpData and WrData timeouts above, a tracker snoop
that is never answered, errors other than the B error of one memory write, poison and
malformed input, treats snoop fan-out and the two data beats as single steps, and
abstracts data to a current or stale bit. Writebacks, evicts, ExclLoad and ExclStore are
issued only while no other request is in flight, so the second of two requests is always a
ReadShared, ReadUnique or Upgrade. A read issued after one of them still races it. The SF
and the LLC evict the line only while at most one request is in flight. So the model does
not check a writeback, evict or exclusive request issued behind another request, or an
eviction beside two requests. Retry overflow is still reached, and the model still fails
with ``INVAL_ON_ANY_LOSS``, ``UNIQUE_GRANT_CLEARS_MONITORS`` or
``EXCL_STORE_NEVER_FORWARDS`` set to false (after 242,759, 409,385 and 407,748 states),
and with ``BI_TIMEOUT_REINSTALLS`` set to false (after 4,217 states).

Timeouts are limited so that the run stays under five minutes on two threads. Each run has
at most one of four events: snoops of one back-invalidation lost or late (any number of
them, only while no request is in flight), one late tracker snoop answer, one SnpData
timeout or one WrData timeout. From then on the caches send one request at a time. So the
model does not check a request that races a lost or late snoop, its timeout or its
reinstall, or two requests on a line after a reinstall. With two requests in flight after
the loss, runs passed 10 million states without an error and without finishing. The WrData
timeout takes a WriteBackDirty whose data is on its way, inval set or not, or whose writer
already holds no copy. The WrData of an atomic or an I/O write is not timed out, because
the model does not have them. With ``WRITEBACK_TIMEOUT_NEEDS_OWNER`` set to false, the
line is written whoever the writer is, and with the assertion above removed the model
fails "no unique or dirty core copy beside an LLC copy" after 155,375 states (2 s on two
threads). Core 1 holds the line in M and sends WriteBackDirty, and core 0's ReadUnique is
forwarded by core 1 from its writeback buffer with wbpend set, so core 1 stays listed.
Its writeback is then accepted, and when its WrData (inval set) comes after the timeout,
the line is written into the LLC dirty with every chunk poisoned beside core 0's UD copy.
With the assertion in place the same run stops on it first. With a timeout that never
writes, the model fails "memory is current when nothing is dirty" after 12,503 states,
when core 1 writes its line back from M and its WrData is late.

The WrData of a WriteBackClean times out only with ``CLEAN_WRITEBACK_TIMES_OUT`` set to
true, and the model then fails "poison on a line whose good copy survives" after 8,729
states. Core 1 reads the line alone and is granted UC, then sends WriteBackClean, and its
WrData comes after the timeout. The SF still names core 1 as owner, so the line goes into
the LLC clean with every chunk poisoned while memory holds the same data good. When a
clean writeback writes nothing at its timeout, the model passes with 4,837,472 states.

The debts are cut down too. No node is fenced, so the fence itself, the
cancelled debts and the dropped flits of a fenced node are left to the RTL tests. A core
whose snoop was lost never pays, and its debt is not recorded, because it would hold only
a generation that the model never reuses. The model has one generation of the tracker and
of the back-invalidation entry, so the next eviction and the next lookup of the line wait
until every late answer has come, and a late answer never meets a reused generation. A
late owner always answers within its data run, so a run that ends with nothing, its
poisoned fill and the owner put back beside it are not modeled. A lost owner is still put
back without the fill. The data run is modeled only for a late owner. When a timeout
leaves only data that a core promised home, the reinstall does not wait for it, and a
sharer that answers late in that time is put back.

The B error is cut down as the lost snoops are. One dirty LLC victim write per run
fails, evicted while no request is in flight and only in a run that has no timeout, and
from that eviction on the caches send one request at a time. The memory write of a
CleanShared can fail in place of the victim write, and a CleanShared is sent only while
no other request is in flight. Every other victim write reaches memory at once, so a
write that waits for an OK B response is not modeled, nor is a newer victim write queued
behind the failed one. The restore pass runs only while no tracker is active and no
back-invalidation is in flight. So the model does not check two requests racing the
failed write, a restore pass between two passes of one request, or a restore beside a
back-invalidation of its line. With two requests in flight until the B response, a run
passed 8,850,000 states in 1,088 s without an error and was stopped.

The pipeline model has two cores and one I/O agent that writes or reads line 0, three
lines in two sets with one SF and one LLC way each, two trackers, one back-invalidation
entry and two write-queue slots. Cores run unique reads only, and it leaves out sharers,
writebacks, partial writes, replacement, ECC, scrub, B-error passes, RSP and SNP egress,
the retry path and every timeout, so the debts, the data run and the grant order are left
to the other two models.

Each rule below was switched off in a variant run and the checker found the
counterexample shown. The rules are in the specification.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Rule
     - Counterexample without it
     - Test
   * - An ExclStore from a core that is no longer listed is never served by forwarding
     - A forwarded CompData cannot carry EXOK, so the core cannot tell whether its store
       succeeded
     - ``unit_trk`` (decision check); top level not yet run
   * - A read granted UC clears every other monitor on the line
     - After a back-invalidation empties the SF, another core gets UC and stores silently,
       and a stale ExclStore then succeeds
     - ``unit_trk``; top level not yet run
   * - A pending writeback met by any snoop that leaves the core in I is sent with inval
     - A stale WriteBackDirty fills the LLC dirty beside the upgrader's UD copy
     - ``upgrade_race``, ``random_sets4`` (cache models follow the rule)
   * - Pins held until the tracker frees
     - A fill in flight loses its SF way and the core holds an unlisted line
     - ``fill_full_set``
   * - Back-invalidation buffer checked in P3
     - An I/O write passes a dispatch-time check and lands while a core still holds the
       line
     - ``bi_victim_req``
   * - Read-after-write and write-after-write holds
     - A read gets stale memory; two writes land out of order
     - ``unit_mem``, ``victim_then_io_write``
   * - Set interlock
     - The second of two same-set reads misses the first's P4 write
     - ``unit_trk``, ``fill_full_set``
   * - BI-full flag counts the P4 insert
     - Two victims in one cycle overflow the buffer
     - ``unit_sf``
   * - A timed-out back-invalidation entry reinstalls the cores that did not answer
     - A core whose snoop was lost still holds the line after the entry retires, and the
       SF does not list it (message model)
     - ``bi_lost_response``
   * - A timed-out back-invalidation entry reinstalls as sharers with no owner when dirty
       data came home or was promised, or the LLC holds the line dirty
     - The reinstalled owner holds a clean copy, forwards it on SnpUniqueFwd, and the
       dirty LLC copy is dropped (message model)
     - ``bi_timeout_dirty_home``, ``unit_sf``
   * - A silent SF owner makes the home copy poisoned, a silent sharer does not
     - A write merges into a stale memory copy while the owner held the only current data,
       or a write is poisoned although home was current
     - ``snoop_timeout_owner``, ``snoop_timeout_sharer``
   * - A core made owner while a write of the line is queued is granted UD
     - A sharer is granted UC beside a victim write that fails, the restore pass yields to
       it, and its clean copy is the only current one (message model)
     - ``berr_upgrade_owner_dirty``
   * - Requests of a line wait while its replayed B-error restore pass waits
     - A read is granted UC from the failed write just before the restore puts the line
       into the LLC dirty
     - ``axi_berr_restore_replay``
   * - A B-error restore pass waits while its line is in the back-invalidation buffer
     - The restore writes the failed line dirty into the LLC while a silent UD owner sits
       in the buffer, and the reinstall then lists that owner as a sharer
     - ``berr_restore_bi_owner``, ``unit_trk``
   * - A back-invalidation job never snoops a core that may still answer an earlier job of
       the same entry and generation
     - A late SnpResp is taken as the answer of the entry's fourth later job, and the SF
       drops a core that still holds that job's line
     - ``bi_late_answer_reuse``, ``unit_sf``
   * - A reinstall names as owner only the evicted line's owner, when it did not answer
     - A silent SC core is made owner beside the silent SD owner, and the SF no longer
       names the dirty copy (message model)
     - ``bi_timeout_dirty_owner``, ``unit_sf``
   * - A tracker hands its line on once its completion has left egress
     - A ReadNoSnp's CompData waits for DAT credit while the next read of the line is
       served by forwarding and completes first (pipeline model)
     - none at the top level yet
   * - A tracker whose snoop job timed out is not given out again until each core that was
       sent its snoop has answered
     - The tracker's fourth later transaction snoops the silent core with the same htid,
       and the late SnpResp is counted for it
     - ``unit_trk``, ``unit_snp``
   * - A SnpResp, SnpData or WrData flit that comes after its timeout has acted pays the
       debt, although it is dropped as a stray
     - The WrData of a WriteBackDirty comes just after the timeout, and the home still
       holds the writer in debt, so its fence clock runs out although it sent everything
       (message model, ``STRAY_PAYS_DEBT``)
     - ``late_pay_write``, ``late_pay_snp_resp``, ``late_pay_bi``
   * - A wbpend answer that a back-invalidation data run takes is counted
     - A UC owner's SnpCleanInvalid is late and the owner sends WriteBackClean. Its wbpend
       answer is taken in the data run, so it is not put back, and its writeback then
       comes from an unlisted core with no count (message model,
       ``DATA_RUN_COUNTS_WBPEND``)
     - ``bi_data_run_wbpend``, ``bi_wbpend_data_run``
   * - Aged classes are granted by the age of their oldest retry
     - With ``QOS_AGING`` at 1, retries of classes 0, 1 and 2 queue in that order. Class 2
       goes first and ages both others, and a grant to the highest aged class then passes
       the class 0 retry a second time (QoS model, ``AGED_BY_AGE``)
     - ``unit_arb``, ``make formal``
   * - Every class that is owed a grant and has room ages on a grant to another class
     - With ``QOS_AGING`` at 1 and only grants to lower classes counted, two class 1
       retries are granted ahead of an older class 0 retry (QoS model,
       ``AGING_COUNTS_EVERY_CLASS``)
     - ``unit_arb``, ``make formal``

Mutants
-------

Thirty one-line RTL faults are drawn once by ``scripts/mutants.py draw`` across the
units, half of them in control logic, and kept in ``dv/mutants/table.tsv`` with the old
text, the new text and the test that must catch each. These are deliberate test bugs,
applied only to a copy of the tree. A unit's rows run in CI once that unit's own test
passes on the unchanged design. A mutant counts as killed only when its test fails, by a
check or by the cycle watchdog of its testbench, and the failure must show in the run's
log (``TEST FAILED`` or a Verilator ``%Error``). One that does not build, runs into the
wall-clock limit (600 s for a unit test, 900 s for a top-level run), ends without a
verdict in its log (killed by a signal or out of memory, for example), or is not run
fails ``make mutants`` like a survivor, unless its row is waived. The reason is printed
on the mutant's line, with the log to read. The copy of a killed mutant is deleted after
its run, and every other copy is kept under ``build/mutants`` for a look.

Each mutant is built in its copy of the tree by the build function of
``scripts/run_tests.py``, with the flags of ``make test``, so the compiler cache that the
test run filled serves every C++ group that the mutated line does not reach. A one-line
change recompiles one or two groups, and Verilator itself takes most of a mutant's build
time. A test of several seeds runs them one at a time and stops at the first run that
fails. ``make mutants`` runs both tables in one pool and starts the rows that need the
top-level testbench first, because their builds are the longest. A mutant that adds a
signal to a header (a force or a new constant, for example) changes the precompiled header,
and then every group of its testbench compiles again. Rows that edit the same line run one
after the other, so F7 takes nearly all of its objects from the build of F6 (97 s against
532 s side by side, in ``make mutants``).

Eight more faults (F1 to F8) are written by hand in ``dv/mutants/checkers.tsv`` and kept
apart from the drawn table. F1 to F5 and F8 each target an assertion that no drawn mutant
or test had made fail, and F6 and F7 stall every directory pass. Such a row names its assertion in the ``fires`` column, and it counts as
killed only when its test fails on that assertion. A failure by any other check leaves the
assertion unshown, so ``make mutants``, which runs both tables, fails on it as on a
survivor. ``scripts/mutants.py run --table dv/mutants/checkers.tsv --only F1,F5`` runs just
the rows given, and ``--table`` may be given once per table.

.. list-table::
   :header-rows: 1
   :widths: 8 42 22 28

   * - Row
     - Fault
     - Test
     - Assertion
   * - F1
     - Every SF way fits the offered entry and generation, whatever cores owe it
     - ``unit_sf``
     - ``a_job_skips_owed``
   * - F2
     - A timed-out back-invalidation job reports as owed the cores it never snooped,
       instead of those that stayed silent
     - ``bi_storm_silent_sharers``
     - ``a_bi_snoop_unowed``
   * - F3
     - A tracker's header rewrite for a read served dirty keeps UC
     - ``axi_berr_held_read``
     - ``a_rewrite_ud``
   * - F4
     - A timeout close sends beat 0 again after memory streamed it
     - ``unit_cmp``
     - ``a_close_no_resend``
   * - F5
     - Beat 0 of a read served dirty leaves UC while its rewrite is due
     - ``unit_cmp``
     - ``a_line_one_resp``
   * - F6
     - Every directory pass replays for 40,000 cycles (``sf_p3_replay`` held at 1), with the
       reference monitor on
     - ``mix_short_timeouts``
     - none, the reference monitor's completion bound stops it
   * - F7
     - As F6, with the reference monitor off
     - ``mix_short_timeouts``
     - ``a_entry_frees``
   * - F8
     - A tracker allocated while an op is in P2 keeps the P3 hit of its old line
     - ``unit_p0``
     - ``a_p0_busy``

F2 kills at the port checker because the SF and its own checker both take the owed
cores from the snoop engine's report, so neither sees a job that snoops a core still owing
its htid. F2 runs against ``bi_storm_silent_sharers``, in which every line of a full set is
shared by a core that never answers a back-invalidation and one that answers late, so a
silent core owes only its SnpResp and not data. The storm of 576 reads brings the buffer
back to each entry and generation while those cores still owe, and the test stops on
``a_bi_snoop_unowed`` with F2. With F2, ``bi_storm_min_timeout`` (silent owners, 144 reads)
and the shared storm cut to 144 reads both pass on this tree, which was not traced further. For F4 the checker leaves the beats of a timeout close out of ``a_beat_once``,
which would otherwise fail in the same cycle as ``a_close_no_resend``.

F6 and F7 leave ``a_p0_wait`` quiet. A replayed pass goes back into the pool behind the
passes that issued while it waited, so in F7 no pass waits more than 52 cycles in P0 while
one pass replays 250 times in a row. The specification gives replays no count, only the
time after the resource frees, and legal runs reach 196 replays in a row
(``bi_storm_reset_timeout``), so the fault shows in a tracker's lifetime.

Cover points
------------

The cover points are ``cover property`` statements in ``dv/cov/vh_cov_points.sv``, which
sits in ``tb_top`` and sees only the slice ports, so each point is defined by what
crosses them. An event class counts as raised when an APB read of ``RAS_STATUS`` shows
its bit or a read of its ``ERR_CNT`` is nonzero. Every test reads ``RAS_STATUS`` and
``RAS_LOG_CTRL`` once after its drain for this purpose. ``make coverage`` fails when
any point below was never hit.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover points
     - Hit when
   * - ``cp_req_read_shared``, ``cp_req_read_unique``, ``cp_req_upgrade``,
       ``cp_req_writeback_dirty``, ``cp_req_writeback_clean``, ``cp_req_evict``,
       ``cp_req_clean_shared``, ``cp_req_make_invalid``, ``cp_req_read_nosnp``,
       ``cp_req_write_nosnp_full``, ``cp_req_write_nosnp_partial``,
       ``cp_req_excl_load``, ``cp_req_excl_store``, ``cp_req_prefetch``
     - A REQ flit with that opcode arrives
   * - ``cp_req_atomic_add``, ``cp_req_atomic_swap``, ``cp_req_atomic_cas``,
       ``cp_req_atomic_smin``, ``cp_req_atomic_smax``, ``cp_req_atomic_umin``,
       ``cp_req_atomic_umax``
     - A REQ flit with that atomic opcode arrives
   * - ``cp_upgrade_listed``, ``cp_upgrade_unlisted``
     - An Upgrade is answered with Comp, or with CompData because the requester was no
       longer listed
   * - ``cp_excl_store_pass``, ``cp_excl_store_fail``
     - An ExclStore gets Comp with EXOK, or with EXFAIL
   * - ``cp_atomic_poisoned``
     - An atomic's CompData carries err OK and poison bit 0 (a poisoned target chunk)
   * - ``cp_snp_shared_fwd``, ``cp_snp_unique_fwd``, ``cp_snp_unique``,
       ``cp_snp_clean_shared``, ``cp_snp_make_invalid``, ``cp_snp_once``,
       ``cp_snp_clean_invalid``
     - A snoop with that opcode is sent
   * - ``cp_snpresp_i``, ``cp_snpresp_sc``, ``cp_snpresp_uc``, ``cp_snpresp_sd``
     - A SnpResp arrives with that final state
   * - ``cp_snpresp_fwd``, ``cp_snpresp_dhome``, ``cp_snpresp_pdirty``,
       ``cp_snpresp_wbpend``, ``cp_snpresp_fwd_and_home``
     - A SnpResp arrives with fwd, dhome, pdirty or wbpend set, or with both fwd and
       dhome
   * - ``cp_fwd_snoop_not_forwarded``
     - A SnpSharedFwd or SnpUniqueFwd is answered with fwd clear
   * - ``cp_wrdata_inval``
     - A WrData beat arrives with inval set
   * - ``cp_retry_qos0``, ``cp_retry_qos1``, ``cp_retry_qos2``, ``cp_retry_qos3``
     - RetryAck in that QoS class
   * - ``cp_pcrd_grant``, ``cp_declined``
     - PCrdGrant or Declined is sent
   * - ``cp_comp_derr``, ``cp_compdata_derr``
     - Comp or CompData with err DERR
   * - ``cp_axi_reads_max``, ``cp_axi_writes_max``
     - 48 AXI reads or 32 AXI writes outstanding at once
   * - ``cp_axi_rerr``, ``cp_axi_berr``
     - An R beat or a B response with SLVERR or DECERR
   * - ``cp_ras_unknown_opc``, ``cp_ras_bad_size``, ``cp_ras_wrong_slice``,
       ``cp_ras_bad_src_kind``, ``cp_ras_bad_node``, ``cp_ras_no_credit``,
       ``cp_ras_snp_in``, ``cp_ras_rsp_stray``, ``cp_ras_ack_stray``,
       ``cp_ras_dat_stray``, ``cp_ras_trk_timeout``, ``cp_ras_wb_unlisted``,
       ``cp_ras_late_grant``, ``cp_ras_grant_reclaim``, ``cp_ras_sf_ce``,
       ``cp_ras_sf_ue_state``, ``cp_ras_sf_ue_tag``, ``cp_ras_llt_ce``,
       ``cp_ras_llt_ue``, ``cp_ras_lld_ce``, ``cp_ras_lld_ue``, ``cp_ras_axi_rerr``,
       ``cp_ras_axi_berr``, ``cp_ras_axi_late``, ``cp_ras_buf_ce``, ``cp_ras_buf_ue``,
       ``cp_ras_bi_timeout``, ``cp_ras_wq_ecc``, ``cp_ras_repl_ecc``,
       ``cp_ras_uncontained``
     - The event class is raised
   * - ``cp_ras_log_overflow``, ``cp_irq``
     - ``RAS_LOG_CTRL`` reads with overflow set, and ``irq`` is high

Points that depend on state inside the slice are not collected at the top level, because
the ports do not show it: the request opcode against the SF state and LLC hit or miss,
replay causes, the back-invalidation entries' inner steps, tracker chain depth and 64
busy trackers, and the read and write holds of the memory port. The unit testbenches
check these cases against their own models, and the line and branch figures below show
whether the RTL reached them.

Coverage
--------

Every build made by ``scripts/run_tests.py`` has Verilator line and user coverage on,
and every test writes its own data file to ``build/test/cov/<test>.dat``. The control
file ``dv/cov/cov.vlt`` turns coverage off in the testbenches and checkers, so the
counts are those of the RTL. ``make coverage`` (``scripts/coverage.py``) merges the
files with ``verilator_coverage --write`` and prints a table of lines and branches hit
per unit and in total. It fails when a test or unit test left no data file, when a line
of the data cannot be parsed, when the total line or branch figure is under 90%, or when
a cover point of the plan was never hit. ``--annotate`` also writes annotated sources to
``build/cov/annotated``.

A line counts as hit when any block that holds it ran, and a branch is each arm of an
``if``, ``case`` item or ``?:`` that Verilator instruments. A module used in several
places counts once, hit when any instance hit it.

The README gives the figures of the last ``make coverage``. ``cp_axi_writes_max`` is hit by
the second wave of
``axi_write_limit``, ``cp_ras_wq_ecc`` by ``write_queue_ecc`` and ``write_queue_ecc_held``,
and ``cp_ras_buf_ue`` by ``line_buffer_ue``.

Lines and branches that no legal stimulus can reach are excluded in
``dv/cov/exclude.tsv``, one row per line or range with the text of its first line and the
reason. A row is found by its text nearest the given line number, so edits elsewhere in
the file do not move it, and a row whose text is gone fails the run.
