Vergennes-HN architecture
=========================

A slice is the home of every line whose address hashes to it. It keeps a precise snoop
filter for the lines held in the 32 private L2 caches, a 1 MB victim-style LLC slice,
and 64 transaction trackers that serialize all work on a line. A request enters through
the mesh ingress, is accepted or retried by the request arbiter, waits in a per-line
chain until it owns its line, and then makes one or more passes down the directory
pipeline. A pass reads the snoop filter and LLC tags of one set together, decides what
happens next, writes the new state and launches the snoops, data-array reads and memory
reads in the same cycle. Data moves on its own path (LLC data array, line buffers, AXI)
and never through the pipeline.

The slice runs on one clock (400 MHz on ASAP7) with one active-low reset, asserted at once
and released through a synchronizer. The three egress credit counters are the exception.
They take ``rst_n`` directly, so that a credit the mesh returns in the two cycles before the
synchronizer lets go is counted, and ``rst_n`` is therefore timed as a synchronous input.
The specification of the ports and registers is the interface document; this document
explains how the slice meets it.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Unit
     - Module
     - Job
   * - Mesh ingress
     - ``vh_ing``, ``vh_ing_crd``
     - Per-channel credit return, the 8-flit REQ buffer, REQ decode, the malformed-request
       filter
   * - Mesh egress
     - ``vh_egr``, ``vh_egr_chan``
     - Per-channel credit counters and output registers
   * - Request arbiter
     - ``vh_arb``, ``vh_arb_owed``, ``vh_arb_hold``
     - Accept or retry, QoS shares, the tracker free list, grant slots and PCrdGrant order,
       prefetch decline. The retry queue and overflow counts of the owed grants
       (``vh_arb_owed``) and the counts of credited requests on their way from the port
       (``vh_arb_hold``)
   * - Transaction tracker
     - ``vh_trk``, ``vh_trk_cam``, ``vh_trk_p0``, ``vh_trk_seq``, ``vh_trk_progress``,
       ``vh_trk_wait``, ``vh_trk_timer``, ``vh_trk_hold``, ``vh_trk_address``,
       ``vh_trk_request``, ``vh_trk_result``, ``vh_trk_pend``, ``vh_trk_send``, ``vh_trk_pin``,
       ``vh_trk_restore``, ``vh_dir_stage``, ``vh_dir_dec``, ``vh_dir_req``, ``vh_dir_io``
     - 64 entries, address CAM and wait chains, P0 issue and set interlock, the P3
       decision table and the P4 command registers, waits, timeouts and completions. The
       entry fields are kept in three stores: the address (``vh_trk_address``) and the
       requester, opcode and size (``vh_trk_request``), both written at allocation, and
       the decision marks and snoop results that later passes read (``vh_trk_result``)
   * - Snoop filter
     - ``vh_sf``, ``vh_sf_way``, ``vh_sf_pipe``, ``vh_sf_row``, ``vh_sf_bi``,
       ``vh_sf_bi_slot``, ``vh_sf_bi_send``
     - SF arrays with SECDED (tag word kept twice), per-way P2 decode, P3 choice and P4
       row update (written from registers a cycle later), pseudo-LRU preferring few
       sharers, back-invalidation buffer
   * - LLC tags
     - ``vh_llt``
     - Tag array with SECDED, RRIP, hit and victim choice. The tag decode and compare of a
       way (``vh_tag_dec``) is shared with the SF
   * - Snoop engine
     - ``vh_snp``, ``vh_snp_jobs``, ``vh_snp_send``, ``vh_snp_rsp``, ``vh_snp_report``
     - Snoop fan-out one flit per cycle, per-job unanswered and sent vectors in three job
       table banks (tracker slots 0 to 31 and 32 to 63, back-invalidation entries), one
       payload RAM for all jobs, SnpResp collection with the stray log and WriteBack-pending
       counts, job reports
   * - Exclusive monitors
     - ``vh_excl``
     - One monitor per requester
   * - LLC data
     - ``vh_lld``, ``vh_lld_rtn``, ``vh_lld_scrub``, ``vh_lld_fill``
     - Four one-port banks, SECDED per 64-bit chunk, per-bank queues, one shared return
       bus, the data part of scrub passes
   * - Memory interface
     - ``vh_mem``, ``vh_mem_wq``, ``vh_mem_wd``, ``vh_mem_rtn``, ``vh_mem_ev``, ``vh_mem_axi_addr``,
       ``vh_mem_serve``, ``vh_mem_slots``, ``vh_mem_rows``
     - 48 AXI read slots, 32-line write queue, read-after-write and write-after-write
       holds, memory-to-requester streaming, AXI errors to poison, return queue. Read
       addresses are kept in 128-row RAMs shared by waiting requests and read slots
   * - Line buffers
     - ``vh_dbuf``, ``vh_dbuf_arm``, ``vh_dbuf_owe``, ``vh_dbuf_place``, ``vh_dbuf_read``,
       ``vh_dbuf_read_addr``, ``vh_dbuf_merge``
     - One line buffer per tracker and per back-invalidation entry, two write ports, byte
       strobes for partial writes, atomic operand store
   * - Completions
     - ``vh_cmp``
     - Builds every outbound RSP and DAT flit; data egress FIFO
   * - Atomic ALU
     - ``vh_amo``
     - Pipelined 32/64-bit ALU on the line buffers, one operation started per cycle
   * - RAS
     - ``vh_ras``, ``vh_fence``
     - Event counters, first error, 8-entry log, interrupt, and a scrubber that walks the
       sets through scrub passes, covering the SF, the LLC tags and the LLC data. Fence
       clocks and the fence register of failed nodes
   * - Registers
     - ``vh_regs``
     - APB4 register file, configuration, performance counters

The sizes that port lists need are macros in ``rtl/include/vh_widths.vh``, and the
localparams of ``vh_params.vh`` and ``vh_flit.vh`` take their values from them. Because
those files are included inside module bodies, a port list cannot see their localparams,
so a file whose ports need a size includes ``vh_widths.vh`` before its module line and
writes the port as ``[`VH_BEAT_W-1:0]``. The header has an include guard, so it can be
included by every file of a build.

Identifiers and addresses
-------------------------

Inside the slice a line is named by PA[47:11] (the slice-local address), because PA[10:6]
follows from the slice index and the hash. The set index is PA[20:11] and the tag
PA[47:21]. The LLC data bank is PA[12:11], the two low set bits. The home transaction ID
carries a bit that tells a tracker from a back-invalidation entry, a 2-bit generation and
the index, so any response names its buffer and is checked against the generation.

Directory pipeline
------------------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - P0
     - Issue one op per cycle: a new request (bypass), chain wake-ups, second passes,
       replays, back-invalidation allocation and reinstall passes, scrub passes, B-error
       restore passes and, after reset, one init op per set. The set interlock holds an op while
       an op of the same set is in P1 to P4.
   * - P1
     - Read the whole row of the SF, LLC tag, pseudo-LRU and RRIP arrays (1R1W macros).
       The tracker computes the mask of ways pinned in that set.
   * - P2
     - SECDED decode and tag compare on all 16 ways of both arrays, a 2-bit sharer class
       per SF way and a syndrome flag.
   * - P3
     - Hit way, victim way, back-invalidation buffer check, and the decision table, which
       either replays the op or produces every command of the pass.
   * - P4
     - Write the rows, move an SF victim into the back-invalidation buffer, and hand the
       commands to the snoop engine, LLC data, memory interface, exclusive monitors and
       completion generator.

P0 picks one op per cycle in a fixed order: init ops, back-invalidation allocation and
B-error restore passes (a replayed one first), tracker passes from the pool, the new-request
bypass and scrub passes. A scrub pass that has waited 63 cycles moves ahead of tracker
passes. A new request bypasses P0 only when its line has no older
tracker, and WriteNoSnp and atomics never bypass, because they first wait for their data.

The pool sees only readiness built from entry registers, because the choice behind it
fills the cycle. Among the open trackers (ready and outside the set interlock) the pool
grants the one whose last pass through P0 is oldest. We keep one bit per pair of trackers
that says which of the two passed last, so a grant bit is an AND-OR over the open trackers.
A tracker held by the interlock keeps its place in this order, and every other tracker can
pass it at most once from the pool before it issues. A round-robin pointer would move past
a held tracker, and trackers of its set that happen to be ready in the cycle the set frees
could then pass it again and again.

Two ports of one entry each go ahead of the pool so that a chain step keeps its length: the
final pass of an atomic in the cycle its ALU result arrives, and the successor of a tracker
whose last outstanding report (its CompData leaving) arrives in that cycle, which hands the
line on at the same time. An atomic followed by another atomic hands the line on before its
CompData leaves (see `Atomic contention`_), and that successor issues from the pool. A pass
through either port, or through the bypass, also moves its tracker to the back of the pool
order. The set interlock compares with its
own copies of the P1 to P4 sets, which keeps the fan-out of ``dir_p1_sla`` to the tag macros
off the choice.

Because the interlock keeps two ops of one set out of P1 to P4 together, every read sees
every earlier write, and rows can be written whole (the macros have no write mask). The
SF is the exception: it registers its new row at the end of P4 and writes it in the next
cycle, because every write data bit drives a macro in each of the eight rows of both tag
copies. An op of the same set can read the row in that very cycle and get the old row
from the RAM, so the SF copies the row being written when the P1 set matches, and that
op decodes the copy in P2 instead of the RAM output. A
way is pinned from its tracker's first pass until the tracker frees, and neither
replacement policy may pick a pinned way, so a line whose data is still on its way to a
requester is never back-invalidated.

A tracker makes up to three passes. The lookup pass decides and launches the snoops and
reads. A commit pass follows when the outcome depends on snoop answers or write data
(forwarding snoops, invalidations before a write, writebacks, CleanShared), and a final
pass writes the line after a partial-write fill or an atomic. A clean LLC line with an
uncorrectable chunk adds a refetch pass that drops the way and reads memory.

An op replays, and never waits in the pipeline, when its line is in the back-invalidation
buffer, when every candidate way is pinned, when the back-invalidation buffer is full,
when fewer than two write-queue slots are free, when a data-array queue is busy, or while
the SF or LLC tags recover from an uncorrectable word. A request also replays while a
replayed B-error restore pass of its line waits to run again. Without that, a read could
be granted UC from the failed write's data just before the restore puts the line into the
LLC dirty. The tracker keeps the line of the waiting restore pass and compares it with the
op in P2, so the replay is a registered term in P3. A replayed tracker backs off 3, 7,
15 and then 31 cycles on successive replays, and 31 cycles at once when its line is in the
back-invalidation buffer. A replayed side pass retries after 7 cycles, except a restore
pass that waits for its line to leave the back-invalidation buffer (see below).

A restore pass that finds the line dirty in the LLC or an owner in the SF writes nothing.
Either one comes from a write or grant accepted after the failed write, such as a
WriteBackDirty or an Upgrade that reached the directory before the B response, and the
failed data would otherwise overwrite the newer line or sit dirty beside the owner's
copy. In P4 the pass then tells the write queue to free the slot
(``dir_p4_restore_drop_valid``) in place of the data-array read that would end it.

A restore pass also replays while its line is in the back-invalidation buffer, on the same
``sf_p3_bi_hit`` that replays a request. The entry may hold the line's only owner, which
the SF lookup cannot see, and a silent owner goes back into the SF only with the entry's
reinstall. If the pass wrote first, the failed line would sit dirty in the LLC in place of
the entry's poisoned fill, beside the owner's UD copy. P0 keeps the replayed pass and
retries it only after an entry of the buffer has freed (``sf_bi_freed``, raised when an
entry's generation moves on). A free seen while the pass was in flight counts as well,
because the buffer check in P3 may be older than it. The tracker checker asserts that no
restore decides while the line is in the buffer (``a_restore_after_bi``).

No other restore pass runs while this one waits, although the entry can take two
``BI_TIMEOUT`` runs. The requests of the waiting line must stay held from the moment the
entry frees until the pass has run again, and the tracker holds the requests of one such
line only. A second pass in flight would need a second register and compare in P2. A
failed slot whose restore waits its turn still serves the reads of its line meanwhile.

Because the restore yields to an owner, an owner made while the write is queued must hold
the line dirty. The write queue compares the line of the op in P2 with every slot that is
not free and registers the result for P3 (``mem_p3_wq_match``). While it is set, an Upgrade
is granted UD and a ReadUnique served from the LLC or from data sent home gets UD. A write
is queued in P4, and the set interlock keeps the next op of its set out of P1 until then, so
the compare never misses a write queued ahead of the op. Reads from memory need no such
term, because the write queue holds them behind the write and turns a UC grant into UD if
the write fails.

A held read can also be closed by the tracker timeout before the B response. Its CompData
then carries poisoned zeros that did not come from memory, and a UC grant would leave the
requester listed as owner with a clean copy that the restore pass would yield to. The memory
interface therefore treats the detach of a held UC read like a serve. If the slot has not
been taken or restored yet, it gives the dirty notice in the cycle of the detach and marks
the slot taken, so the close goes out UD and a later B error frees the slot without a
restore pass. The notice arrives a cycle before the tracker can hand the close to the
completion generator. The serve engine holds its own notice in that cycle and takes the
line one cycle later. A served reader whose tracker detaches in its notice cycle still
takes the line for the same reason. The memory checker asserts the notice for a held read
(``a_detach_held_dirty``).

A CleanShared cannot be handled by a grant, because SnpCleanShared itself leaves the owner
clean. When the write of the owner's data fails, the B error sends the tracker back to the
directory for a pass at step 2 (``clean_berr`` in ``vh_trk_progress``), and its held Comp
waits for that pass. A timeout that closes the wait for the B does the same, because the B
can still fail after the tracker has freed, and nothing would then take the line from the
owner.
If the SF still names the owner in U, the pass sends it SnpUnique and moves to step 3,
which puts any dirty data that came home into the LLC and writes the SF from the answer.
Step 3 never leaves an owner. A core that kept the line or never answered stays listed as
a sharer, so the restore pass does not yield to it. A CleanShared never refetches, so it
uses step 3 for this, and ``vh_dir_req`` leaves it to ``vh_dir_io``. The write queue holds
a failed slot in the serve state while the tracker that waits for the write is live
(``wq_waited``, cleared by the tracker's free), so the restore pass only runs once the SF
no longer names the owner. The tracker checker
asserts both (``a_clean_berr_pass``, ``a_restore_after_writer``), and that step 3 writes the
SF in state S whenever it lists anybody (``a_recall_no_owner``).

An owner that never answered the SnpCleanShared cannot be recalled, because it still owes a
SnpResp with our htid, and we cannot demote it to a sharer, because the late snoop leaves
it in UC and a reader beside it would break the single-writer rule. For it the step 2 pass
sends nothing, leaves the SF alone and writes the tracker's own buffer, which holds the
line that went to memory with every chunk poisoned, into the LLC dirty. ``owner_lost`` from
``vh_dir_req`` tells us this case, as it does at step 1, and a fenced owner is caught by
the same term. The restore pass then yields to the dirty LLC copy. Later requests snoop the
owner first and fall back on the LLC when it answers without data. A ReadUnique that the
owner forwards keeps such a dirty LLC copy instead of dropping it, because the forwarded
copy may be clean.

An owner that answered but whose SnpData the timeout closed still owes the missing beats
with our htid, and the recall's data would come with the same one. The step 2 pass treats
it like a silent owner (``recall_owner`` in ``vh_dir_io`` leaves it out) and puts the
buffer, with those beats poisoned, into the LLC dirty beside it. A later CleanShared of
such a line writes the dirty LLC copy to memory at step 1 when the owner sends nothing
newer, as the lookup pass does for a line without owner, and drops the LLC copy when the
owner's data goes to memory instead. Both passes only clean the LLC tag, so ``vh_dir_dec``
leaves the buffer write out of their LLC command.

The write queue hears the free straight from the tracker (``trk_mem_free_valid``), not the
later return to the arbiter. A recalled owner that never answers keeps its tracker held in
``vh_trk_hold`` until its SnpResp comes, which may be never. Waiting for that return would
keep the failed line out of the LLC, and once the owner dropped its copy a read would get
the line without poison. A checker bound to the slice asserts that a slot stops waiting
in the cycle after its tracker's entry frees (``a_wait_live``).

Only one restore pass is in flight at a time. P0 takes the next one from the write queue
only after the last has passed P3 without a replay, so a single register in the tracker
holds the line of the waiting pass. The tracker checker asserts this
(``a_restore_single``).

The back-invalidation buffer check gives the same answer as a compare in P3, but we make
the line compares a cycle early to keep them off the path to the SF output. While an op is
in P2, its line is compared with every entry as it will be in P3 (an entry written in that
cycle counts with its new line). A line can also move into the buffer in the very cycle the
op is in P3, from the op ahead of it in P4, and such a request must replay too. For that
case the op ahead compares the tag of every way of its row with the P2 line while it is in
P3, and in P4 its insert selects the result for the way it moves out.

A tracker hands its line to the next tracker in the chain once only array writes remain
and its completion has left for egress. The array writes can stay behind because the data
array keeps the order of its commands per bank. The completion cannot, because RSP and DAT
have their own link credits, and a successor's snoop or CompData could reach the mesh ahead
of a completion that waits for credit. The completion generator reports each tracker RSP
flit and the last beat of each CompData when egress takes it, and the tracker counts the
report in the cycle it arrives. A tracker frees itself when nothing is left.

The tracker timer (``vh_trk_timer``) hears a SnpResp or data beat only through the report
of the snoop engine or the line buffer, a few cycles after the flit has passed
ingress, and a timeout that acts in between would close a wait whose answer is already
being taken. So ingress tells the timer which tracker each inbound DAT flit names
(``ing_dat_hint_valid``), and the timer reads the SnpResp htid from the RSP register it
already watches for CompAcks. Such a flit holds the tracker's timeout request for 8 cycles,
which covers the report delay when neither unit is busy, and the report then restarts the
count. The hold does not
restart the count itself, and once the timeout is due a flit can renew the hold only once,
so strays with the tracker's htid delay the timeout by at most 16 cycles. The other half is
the flit that arrives while the timeout acts. The snoop engine treats a SnpResp that comes
with the abort as late, and the timer sends the line buffer a notice in the cycle after the
timeout (``trk_dbuf_tmo_valid``), after which the buffer refuses beats for that tracker
until the close or a new arm arrives. A flit is then either heard before the timeout acts or
is a stray, never both. If the snoop engine or the line buffer is busy enough that a
report comes more than 8 cycles after its flit, the window opens again, which we accept
because it needs many reports at once.

The SnpResp wait opens only once the last snoop of the job has been picked for the SNP
egress register. The snoop engine exports its per-slot to-send flag (``snp_trk_unsent``),
and while it is set the tracker waits on nothing outside. A timeout marks the tracker's
snoop wait closed (``e_snp_closed`` in ``vh_trk_wait``), so an aborted job that still
sends its last snoops is not timed out again.

A tracker whose snoop job timed out can still get late SnpResps with its htid, and four
frees later it carries that htid again. Instead of keeping owed cores per tracker and
generation (8,192 bits), we keep the job slot. When the snoop engine reports an aborted job
that still has cores both sent and unanswered, the slot becomes owed (``slot_owed`` in
``vh_snp_jobs``) and keeps those bits. A SnpResp that names the slot's htid and is not
taken clears its core, as it already did between the abort and the report, and the slot
stops being owed once the last core is heard. The SnpResp is still logged as a stray. The
tracker frees and advances its generation as usual, but ``vh_trk_hold`` passes the free on
to the arbiter only when the slot is not owed (``snp_trk_owed``). An owed tracker is held,
and held trackers whose slots have cleared go back one per cycle, ahead of new frees, with
a round-robin pick among them. A new free that meets such a return is held for a cycle.
The owed flag is set with the report, and the tracker cannot free before it has seen the
report, so the free always sees the flag.

This costs one flop per slot and one per tracker, and every free reaches the arbiter a cycle
later, because the owed lookup is registered. A silent core costs the whole tracker rather
than one generation of it, which we accept because a snoop timeout is rare and the other 63
trackers carry on. One job at a time per tracker is enough, because a transaction starts a
second snoop job only for the CleanShared recall, and that follows a job whose owner
answered and sent every beat it promised. The snoop engine checker asserts that no job
starts on an owed slot (``a_dir_job_owed``), and it keeps its own record of the cores that
were sent a tracker snoop and have not answered it, taken from the SNP and RSP ports, and
asserts that no snoop goes to a core that still owes its htid (``a_snoop_not_owed``). The
tracker checkers assert that no snoop job starts for an owed tracker and that no owed
tracker is given back (``a_snoop_not_owed``, ``a_free_not_owed``).

Late data is held the same way. When a timeout closes a WrData or SnpData arm with beats
missing, ``vh_dbuf_owe`` records the arm's sender, its generation and the missing beats,
two records per tracker and one per back-invalidation entry and generation. Every inbound
DAT flit is compared with the records, whether or not a buffer takes it, and a beat from
the debtor with the old htid clears its bit. A tracker with a record is held in
``vh_trk_hold`` exactly like an owed slot, and a record on a back-invalidation generation
adds its core to that generation's owed cores in ``vh_sf_bi_slot``. A late SnpResp with
dhome clear from the debtor of a SnpData record ends the record, because a silent owner
that answers without data has nothing more to send.

The tracker close reaches the line buffers a few cycles after the timeout notice, and from
the notice on ``vh_dbuf_arm`` refuses the tracker's beats. A beat refused in that window,
or in the close cycle, would come too early to pay a record that does not exist yet, so the
arm keeps two bits per arm of such beats from the arm's sender and generation, and the
close leaves them out of the record. A close whose missing beats all came this way records
nothing. This costs four flops per tracker, and the late test reuses the decode of the
accept test. The record's valid gains an AND and a 2-bit OR after the close lookup, and the
unit meets the clock with it (``make synth UNIT=vh_dbuf_arm``). The line buffer checker
keeps its own set of the beats each arm's sender has sent and asserts that every record
holds exactly the expected beats not among them (``a_wr_debt_unpaid``,
``a_snp_debt_unpaid``, ``a_bi_debt_unpaid``) and that a tracker close with such beats
always records them (``a_wr_debt_recorded``, ``a_snp_debt_recorded``). Late SnpResps need
nothing of this kind, because an aborted job hears them from the abort on, in the report
cycle too, and a back-invalidation job's report and its late answers reach
``vh_sf_bi_slot`` in the same cycle, where the answer wins.

Debts would still last for ever if a node never paid, so ``vh_fence`` gives each of the 40
requesters a fence clock. We take the set of debtors from three places (the owed job slots
of ``vh_snp_jobs``, the owed generations of ``vh_sf_bi_slot`` and the records of
``vh_dbuf_owe``), register it, and run a 12-bit down-counter per node on a shared 256-cycle
prescaler while the node owes anything. The counter is loaded from ``FENCE_LIMIT`` when the
node starts to owe, so a register write only affects clocks started after it. A node whose
counter runs out while it still owes is fenced, at most one per cycle, lowest first.

The fence is a registered 40-bit vector (``fence_nodes``) that goes to ingress, the snoop
engine, the SF and the line buffers. Ingress drops RSP and DAT flits of a fenced node and
sends its requests down the malformed path with class ``FENCED``. The owed slots and the
owed generations mask the fenced cores out of their owed test, which is a column AND across
the 64 slots and the 32 generations. The data records compare their debtor with the node
fenced in that cycle (``fence_new_node``), 160 seven-bit compares, and clear on a match.
Nothing is searched, and every hold on the node is gone within four cycles of its fence.
The fence checker asserts that fences are sticky and one per cycle, that only an expired
clock fences, and that three cycles after a fence no unit reports a debt of that node
(``a_fenced_owes_nothing``).

The tracker also gets ``fence_nodes``, for the requests that a fenced node already has in
trackers. We look the requester's bit up in P2, where the tracker view of the op is read,
and register it into P3 beside the rest of the view. P3 is the tightest stage, and the
40-to-1 select of a seven-bit node number then stays out of it. In P3 the flag only
selects fixed values at the outputs of the decision: no snoop, no SF or memory command,
no read, no exclusive-monitor change, the error completion, no CompAck wait and both pins
released. One case still writes, because a read or Upgrade whose snoop brought an owner's
dirty line home holds the only copy of it. That pass writes the buffer into the LLC dirty
and keeps its LLC pin, and it replays like any LLC fill. The tracker fence checker
(``vh_trk_fence_chk``) samples the fence in P2 by itself and asserts that such a pass
sends no snoop, writes neither the SF nor memory (a dirty LLC victim aside), changes the
LLC only by a dirty fill from its own buffer, and ends the request.

A CleanShared past its lookup pass is left out of all this (``fenced_clean`` in
``vh_dir_dec``) and runs on as if its requester were not fenced. Cutting it short at step
1 or 2 would leave the owner listed in U with a clean copy beside a failed write, and the
restore pass would yield to it. Its passes still raise ``dec_p3_fenced``, so the Comp takes
the error format (DERR, state I) and ``vh_trk_send`` gives it htid 0. The fence checker
leaves these passes out as well.

The snoop engine keeps a job's line only in its payload RAM, so a ``FENCED_OWNER`` record
takes its line from elsewhere. The tracker or the back-invalidation entry of the job still
holds the line while the record is on offer, so the engine sends the index from the
record's info field to a third read port of the tracker's address table and to a read port
of the entries in ``vh_sf_bi``, and puts the line that comes back into the record. This
adds no flops, only a 64-to-1 and an 8-to-1 select of the line and the path out of the
report register and back.

Back-invalidation
-----------------

An SF victim, or a way whose state word was lost, moves into one of the eight entries of
the back-invalidation buffer. The entry sends one SnpCleanInvalid job to every listed core
and waits for the job to end and for any data a core sends home. Dirty data then goes into
the LLC through a BIA pass, and the entry frees once the LLC data array reports the write.

The entry's timer covers the SnpResps first. When it runs out, the job is aborted and the
cores that did not answer must go back into the SF. Any op in the line's set can carry
that reinstall, because the set interlock makes it the only op on the row, and a request
that carries it is replayed. With no traffic in the set the entry asks P0 for a reinstall
pass (kind BIR) through the same request port as its BIA pass. A BIR pass writes nothing
outside the SF. When the pass finds every way of the set pinned, the entry keeps holding
and waits 16, 32, 64 and then 128 cycles before it asks again, so a set that stays pinned
costs few P0 slots. A reinstall that needs an SF victim normally needs a free entry, but an
entry with nothing else to do gives its own slot to the victim in the same cycle, so a full
buffer cannot hold the reinstall up. An entry named by a waiting pass request is not handed
out again before the grant, because the request carries the entry's line. For the same
reason a holding entry is not locked for its own pass while an op in P3 or P4 takes its
reinstall. P3 decides on the own slot a cycle before P4 inserts the victim, and a lock taken
in between would see the entry's line change under it.

A core may answer after the timeout has ended its job, and its SnpResp then carries the
htid of that job. With a 2-bit generation a later job of the entry can carry the same htid,
so the buffer keeps, per entry and generation, the cores that were sent a snoop and had not
answered when a job ended (``use_owed`` in ``vh_sf_bi_slot``, 32 vectors of 32 bits). The
snoop engine reports them with the job (``snp_sf_done_owed``), and the buffer ORs them into
the vector of the job's generation. The engine also reports every SnpResp that names an
entry but is not taken (``snp_sf_late_valid``), which clears its core. An aborted job that
hears a core before it reports leaves that core out. Nothing else clears a bit, so a core
that answers late by any amount is still covered.

A victim can only use an entry and generation whose vector misses every core it lists. We
do not search the 32 vectors for it, because the victim is known only after the P3 way pick.
Instead the buffer registers an offer each cycle, and the pipeline checks the victim against
that one vector. The offer is the lowest free entry that has a generation with an empty
vector, with the first such generation from the entry's next one, so with every core
answering the generations step in order and every victim fits. The second lowest
such entry is kept as a spare, because the offer is a cycle old and the insert in P4 may be
taking it (``offer_taken``). When no free entry has a clean generation, the offer walks the
entry and generation pairs (``scan_use``), one pair per cycle while the pair's entry is
busy, and one pair for each victim that met the offered vector (``bi_look_miss``).

P2 compares the holders of every way with the offered vector and registers the result
(``p3_fits``), so P3 loads only one more register bit per way. While the offer is not
clean, the P3 way pick passes over ways that do not fit, and a silent core therefore holds
up only its own lines, not the whole set. When no unpinned way fits, the pick falls back to
every unpinned way and the victim replays as described below. The pick never walks the
pseudo-LRU tree with an empty candidate vector, because the walk would then end on whatever
way the tree points at, pinned or not. The P2 compare used the offer of the cycle before,
so when the offer has changed since (``bi_look_free_moved``) no way counts as fitting. A
victim that does not fit sees ``sf_p3_bi_full`` and replays as for a full buffer, and the
replay meets the next pair. A lost state word can be held by any core, so its recovery needs
a clean offer. The insert carries the chosen generation (``bi_ins_gen``) into the entry and
to the line buffer arm.

A holding entry that gives its own slot to the victim of its reinstall is checked the same
way. While the op is in P2, the buffer finds the entry that may carry the reinstall of the
op's set and sends the vector of its offered generation (``bi_look_own_owed``). That is the
first clean generation after its current job, or else the entry's own pointer
(``own_ptr``), which steps each time a victim met it. P2 registers a second fit bit per way
(``p3_own_fits``), the P3 way pick accepts a way that fits either offer, and the own slot is
taken only when P3 names the same entry and its victim fits. Without this the buffer could
lock up when every entry holds a reinstall and every generation is owed, because a
reinstall in a full set needs a victim and no entry would be free to take it.

The SF checker keeps its own copy of the vectors, taken from the job and report ports,
and asserts that no job snoops a core in the vector of its generation
(``a_job_skips_owed``). Like the buffer, it clears a fenced core from every vector, because
the fence cancels the core's debts and a later job may list it again. A second checker,
bound to the slice top because the rule needs the SF and the snoop engine together, rebuilds
the debt from the flits at the ports. A
SnpCleanInvalid sets it for its target and htid, and a SnpResp with that htid from that core
clears it. The checker asserts that no SnpCleanInvalid goes to a core that owes its htid
(``a_bi_snoop_unowed``).

When the job ends with the evicted line's owner unanswered, the owner still owes its data,
so the entry does not free and does not put anything back yet. It restarts its timer for one
more run and leaves the line buffer armed for the owner. The owner's snoop may only be
late, so while this run lasts the line stays in the buffer and every request of it replays.
The run ends in one of three ways.

- SnpData arrives. The line goes into the LLC dirty through the usual BIA pass, with any
  missing chunk poisoned when the run closed the buffer early.
- A late SnpResp of the owner with dhome clear arrives (``snp_sf_late_dhome``). The owner
  owed no data, so the wait ends without a fill (``ent_own_clear`` before the job end,
  ``ent_data_wait`` after).
- Nothing arrives by the B-th tick. The SF closes the line buffer, which fills every chunk
  with poison, and the line goes into the LLC dirty.

A core that answers is not put back, but in the third case the silent owner goes back as
owner in its old state (U or O), beside the poisoned LLC copy. We keep it as owner because
it may still hold the line unique, and a reader must snoop it rather than be served from
the LLC. For example, core 20 holds a line in SD beside sharer 3 and neither answers. The
line goes into the LLC with every chunk poisoned, and the reinstall writes O with owner 20
and sharers 3 and 20. A later ReadShared snoops core 20 and gets its data if it still has
it, and the poisoned copy otherwise. This breaks the rule that a valid LLC copy means no
core is owner, but only with a poisoned copy, and it is the one case where a reinstall
names an owner. In every other case the silent cores go back as sharers (S) with no owner.

The insert stores the victim's owner and state (``ent_owner``, ``ent_own_state``) and marks
a buffer armed for the owner (``ent_named``). The state drops to S when the owner answers
in time, when dirty data reaches the buffer, and when the owner's late SnpResp comes in the
run. ``ent_own_silent`` says that the run is still waiting for the owner's SnpResp. Every
silent core goes into the sharer vector, the owner included, because the tracker takes a
core as listed only from that vector, and the line is marked unconfirmed. The P4 row builder
keeps an owner exactly when the entry hands it U or O (``re_keep_owner``). The LLC
answers the reinstalled tag (``sf_p4_re_tag``, ``llt_p4_re_dirty``), but the row builder
leaves the answer unused, because a kept owner always sits beside the entry's own fill.

The owner's late SnpResp in the run pays its debt and is not a stray. The buffer shows the
snoop engine which entries wait for which owner and generation (``sf_snp_owed_open``,
``sf_snp_owed_gen``, ``sf_snp_owed_core``), and ``vh_snp_rsp`` leaves a matching answer out
of the ``RSP_STRAY`` log and marks it when it passes it on (``snp_sf_late_owed``). The
owner's SnpData needs nothing extra, because the buffer is still armed for it.

The late SnpResp of any other core of the job reaches the buffer the same way, unmarked and
logged as a stray. When the entry's run was open as the answer reached the port
(``ent_run_seen``), the buffer drops the core from the vector, so it is not put back. The one
exception is an answer with a state other than I or with wbpend set, which keeps the core
listed as after any snoop. The snoop engine does not count such an answer, so a crossing
writeback must still find its core listed. The buffer takes the state and wbpend bits from
the inbound SnpResp itself and registers them beside the late report (``late_keep``).

An owner that had already sent a writeback answers from its writeback buffer with wbpend
set, and its writeback will find it unlisted. ``vh_snp_rsp`` therefore counts a data-run
answer with wbpend just as it counts one that the job takes. We load the count from a
registered copy of the answer, a cycle later, to keep the job table read off the 32
counters. The entry must then never put that owner back, because the extra count would
later excuse a real ``WB_UNLISTED``.

So the run takes an answer only while the entry cannot finish its wait (``ent_run_open``),
that is after the job end and before the line buffer has reported, and an answer that the
buffer applies holds the entry's completion back by one cycle. Every answer taken in the run
is therefore in the vector before the entry decides whether it has a reinstall, and no
answer changes the vector of an entry that has left its wait. For example, when the owner's
SnpResp reaches the port two cycles after the close and the buffer reports in that same
cycle, the answer is taken, and the entry completes one cycle late with an empty vector. It
fills the poisoned line into the LLC and frees without a reinstall. One cycle later the answer would be a stray, and the owner
would go back into the SF.

A fenced owner follows the same path. The snoop engine answers for it with its data
promised, or the job had been aborted and ends with it unanswered. Its beats are dropped
at the ingress, so the run always ends with the close and the poisoned line in the LLC.
When the fenced owner is the only core left unanswered, the job end is not a timeout, so the
entry puts nothing back.

The close is a pulse of ``sf_dbuf_close_valid`` with the entry in ``sf_dbuf_close_bi``. The
line buffer fills every missing chunk with 0 and sets its poison, and answers with its usual
``dbuf_sf_done_valid``. The line buffer must ignore a close for a buffer that has already
reported done, because the data can complete in the cycle the close is sent. The same close
ends the wait for data that an owner promised in time (dhome set) and never sent.

A buffer that is not armed for an owner (``ent_named`` clear, as after a lost state word)
can take SnpData from a core whose SnpResp never counts, for example one in an undefined
state that the ingress drops. For a back-invalidation those beats may be the only dirty
copy. So when the first timeout ends such a job without a promise of data, the entry closes
its buffer at once instead of freeing. A buffer that took nothing reports done clean, and
the entry goes on to its reinstall. A buffer that took dirty beats reports done with
``dbuf_sf_done_pdirty`` set, and the entry asks for a BIA pass like any entry with data
home, with a missing beat poisoned. The close adds a few cycles to a timeout without data,
and in ``unit_sf`` (``make test``) such an entry frees within 15 to 18 cycles of its
timeout, inside the 32-cycle bound.

The line buffer marks a done that comes from a close with ``dbuf_sf_done_closed``. A closed
arm never completes with a beat, so the flag is set exactly for close reports. The entry
queues ``BI_TIMEOUT`` when the job ends with a core other than a fenced owner unanswered,
not when the timer runs out, because an answer taken before the abort reaches the job
cancels the timeout. A close at the end of the data run queues ``UNCONTAINED``, and also
``BI_TIMEOUT`` when the job itself ended in time, so every job counts one ``BI_TIMEOUT`` at
most. A close at the job end queues ``UNCONTAINED`` when any beat was dirty. The entry
offers its records to the log one per cycle, its ``BI_TIMEOUT`` first, and keeps its slot
until the last one is taken, because the record reads the entry's line.

Data path
---------

The LLC data array has four one-port banks. A beat is four chunks of 64 bits, each coded
with its poison bit under one 8-bit SECDED code (292 bits). A line read takes two cycles
on its bank, which matches the one flit per cycle of DAT egress. All banks share one
return bus, and the bank scheduler starts at most one beat per cycle and books the
destination (data egress FIFO, line buffer or write queue) when it starts the read. A
read for egress starts only when the FIFO has room for both beats, so the two beats of a
line leave back to back.

The address, enable and write data of a bank are registered after its port mux, in one
copy per group of eight macro rows, so that a flop drives the macro pins. This adds a
cycle to every bank access but not to the bank occupancy.

A read that corrects a single-bit error writes the corrected beat back to its bank. The
write-back waits in a four-entry queue for a cycle in which no read or fill uses the bank.
A fill of the same row decided after the read holds newer data, so a queued write-back is
marked stale when such a fill is seen and leaves the queue without writing. A beat of a
dirty line with an uncorrectable chunk is written back the same way, with that chunk's
poison bit set and fresh check bits, so the error turns into poison once and later reads
find nothing to report. A beat of a clean line with an uncorrectable chunk is not written
back, because the rewrite would hide the error, and the tracker refetches the line instead.

The read stages cannot stall, so the queue is kept from overflowing at the source. No
demand read starts while the queue holds an entry or stage D holds a beat that will enter
it. When a read does start, at most the two beats in stages B and A and the two beats of
the new line can still need an entry, which four entries cover. With no read starting, the
head of the queue waits only for beat 1 of the last read, a fill write or a scrub access
on its bank, so the queue drains within a few cycles (an assertion checks 16). A read
that finds no error never meets the hold, so the idle latency and the read bandwidth are
unchanged, and a burst of errors costs a few start cycles each.

A clean line with an uncorrectable chunk stays in the array until the refetch pass or the
scrubber's drop pass invalidates it, so the scrubber and a demand read can both meet it.
The read-return path keeps a small table of the last four clean beats it reported
uncorrectable (bank, row and beat), compared at stage A. A read that matches reports no
event, and a fill write to the row clears the entry. Four entries are plenty, because an
entry only has to live from the first report to the drop, which is one scrub pass or one
refetch.

Each line buffer (64 for trackers, 8 for back-invalidation entries) holds two beats in
two 1R1W halves, so two writes can land per cycle. Writer data with its byte strobes and
fill data of a beat live in opposite halves, and a read merges them byte by byte, so a
partial write never needs a read-modify-write. Inbound DAT and LLC returns are never
refused. Memory returns (held through RREADY) and ALU writes share one write slot, and they
wait when both halves are taken. A queued memory return normally goes first, but an ALU
write that has been passed over once takes the slot next, because R can keep the memory
queue busy for as long as reads stream in and would otherwise hold an atomic indefinitely.
A fill's poison survives only in chunks that the writer did not fully cover.

LLC returns and inbound beats can take both halves in every cycle for as long as the
traffic lasts, so the shared slot keeps an age. After 4 refused cycles it is placed ahead
of the inbound queue head, whose beat waits in the queue. That is enough unless the LLC
return of the same cycle is bound to the half the shared write needs, which happens when
both are fills of beats whose writer data sits in the other half. For that case the buffers
raise ``dbuf_lld_hold`` after one more refused cycle, and the bank scheduler starts no read
into a line buffer while it is high. The hold comes from a flop and gates only reads into a
line buffer, in the same term as the booking check of egress reads. Reads already started
return within 6 cycles, so the slot is refused at most 11 cycles in a row, which the
checker asserts (``a_shared_slot_bound``), together with 24 cycles for each of the two
writers that take it in turn. A displaced inbound beat costs the inbound queue one entry,
at most once in every 5 cycles.

Each buffer is armed by its owner for WrData (a line or an atomic operand) and for SnpData,
and an inbound beat is accepted only when its HTID names an armed buffer with the same
generation, it comes from the node that the arm names and its beat is still expected. The
tracker arms WrData with its requester and SnpData with the core that P3 picks as the only
possible sender of dirty data (the forwarding target of a read, else the SF owner). The
back-invalidation buffer arms with the victim's owner, or with "any core" after a lost
state word, and such an arm then keeps the sender of its first beat. Node codes 126 (any
core) and 127 (no node) can never arrive, because ingress drops every flit from a node
above 39. The sender compare runs in parallel with the generation compare on the registered
DAT flit, so it puts no compare in series on the accept path. Accepted beats can wait in
the inbound queue, so a beat is checked once more against the buffer's arm when it is
written, and dropped and logged (``DAT_STRAY``) if the tracker was freed or armed again
meanwhile. The counter takes one event of a class per cycle, so such a drop is counted in a
later cycle without an inbound stray. Its log record is queued in the cycle of the drop
like any other.

The line buffers can raise five events in one cycle: ``BUF_UE``, an inbound stray, a stale
drop, ``AXI_LATE`` and ``BUF_CE``. Each is counted in its own cycle (the stale drop aside),
and its log record joins an event queue in that order. The queue offers one record per
cycle to the log and holds eight more behind it, so a stray stream with stale drops and
late memory beats mixed in is logged in full as long as the extra events do not pile up
past eight. An event that finds the queue full is only counted. For example, strays every
cycle together with a late memory beat every other cycle fill the queue after 16 cycles,
and from then on one event in three is only counted.

When a wait times out, the tracker (or the back-invalidation buffer) closes the buffer
instead of dropping it. Every beat that the writer has not sent then reads as data 0 with
full byte strobes and every chunk poisoned, the arm takes no further beats, and the usual
done report follows with poison set once the beats queued ahead of the close have been
written. Missing SnpData is marked as fill data, so the writer's bytes still win over it. A
beat that reaches a back-invalidation buffer in the same cycle as its close is kept. A
tracker buffer refuses beats from the timeout notice on until the close, so a beat that the
timeout did not hear is a stray, and it pays its sender's debt as described under the
tracker above. A close that finds every beat of the arm already received changes nothing,
and the arm reports done exactly once either way.

A memory read into a buffer (the fill of a partial write, a refetch or an atomic's line) is
recorded when the directory issues it in P4, and each beat is taken into the buffer's memory
queue only while that read still expects it. Memory reports the read done once its last beat
is in that queue, so a read of a beat whose memory beat is still queued waits until the beat
has been written. When the tracker timeout ends the read, the tracker detaches it from the
memory interface, and the buffer marks every beat not yet taken in as fill data 0 with every
chunk poisoned, so the writer's bytes still win over it. A memory beat for a read that is no
longer expected is dropped and logged (``AXI_LATE``). A buffer close from the tracker covers
an outstanding memory read in the same way.

A streamed read is reported complete in the cycle after its last beat enters the return
queue, whether or not its beats have left for egress, because a beat that R has given must
reach the requester even while it waits for DAT credit.

The memory interface drops the beats of a detached read in two places. A beat that R
delivers after the detach never enters the return queue. A beat already waiting in the
queue is marked and leaves at the head without being sent when its read goes to a line
buffer, or when it entered the queue in the cycle before the detach. The tracker acted on
its timeout in that cycle and could not have heard the beat, so the beat is late. Other
queued beats of a streamed read still go to the requester. A dropped beat is logged with
its own line, tracker, RID, RRESP and RLAST. A queue entry carries its RID and RRESP from
R, and its line from the event copy of the address rows, which is read in the cycle after
the beat is taken, so an entry pushed in the last cycle takes its line from that read.
RREADY is low in a cycle in which the queue drops a beat, so the two drop points never
report in the same cycle. The same fields travel with every beat on the return bus, so a
beat that the line buffers drop is logged with them too.

A streamed read can time out after R has given its beat 0. The completion generator keeps
two bits per tracker for this. One is set while beat 0 of a streamed line has left and beat
1 has not, and the other once the whole line has left, until the tracker's next header. The
poisoned CompData of the timeout waits while the return queue still holds a beat of its
tracker that will be sent, and then starts at beat 1 in the first case and sends nothing in
the second, so no beat reaches the requester twice. The bits are exact because the detach
reaches the return queue a cycle before the tracker can hand the close to the completion
generator, so by then the queue holds only the beats that still go out.

A streamed read served from a failed write's data is granted UD, but its header is written
UC in P4 and rewritten later. The memory interface tells the tracker and the completion
generator when it takes the line, at least three cycles before the first beat can enter the
return queue. The tracker's rewrite then waits for a cycle in which the pipeline writes no
header, so it can land before, between or after the two beats. We therefore keep a
rewrite-due bit per tracker from that notice until the rewrite is written, send every beat
loaded meanwhile with UC turned into UD, and do not take the rewrite as the start of the
next line. Both beats and any close then carry UD, and a close after the whole line still
sends nothing.

The checker relies on a rule of the tracker side. A tracker writes a header for every
CompData line it sends, and it writes the next one only after the line has left, so the
first header other than a rewrite written after a tracker's last beat starts its next line.
A header written while a rewrite is due must carry UD (``a_rewrite_ud``). With that, the
checker asserts that a timeout close sends none of the beats already streamed
(``a_close_no_resend``), that no other beat of a line is loaded twice (``a_beat_once``) and
that the two beats of a line leave with the same resp (``a_line_one_resp``). A close that
finds its whole line gone sends nothing and needs no header. A testbench that drives the
completion generator directly must keep to the same rule, because two lines under one
header look like one line sent twice.

The atomic ALU is a pipeline that starts one operation per cycle. A pending operation is
picked in round-robin order and its fields are read from a small RAM, and the target beat
and the operand are read from the line buffer. One stage then aligns the target word, does
the add and both compares side by side and merges the result into the beat, and the last
stage offers the beat to the buffer. The operation is reported done and its old value
stored as it enters that last stage. When the buffer holds off the write, the last stage
waits and the operation behind it goes back to pending and is read again later. Nothing else
writes a buffer while its atomic runs, so a second read finds the same data.

After a close of its WrData or SnpData arm the tracker goes on as if the data had arrived,
so an I/O write puts the line away poisoned where data was missing. A writeback does so only
for a WriteBackDirty whose writer the SF still names as owner (``writeback_owner_dirty`` in
``vh_dir_req``). Any other writer gave its line up to a snoop with wbpend, or held it clean,
so the commit drops its buffer as if the data had come with inval set and the LLC keeps what
it had. A writeback still removes its writer from the SF. A read or an atomic whose data was
closed sends CompData with data 0 and every poison bit set, and the atomic writes nothing. A
partial write whose memory fill was ended by the timeout makes its final pass as usual and
writes the merged line, so the chunks it covers keep its bytes and the others are poisoned.

SnpData that nobody promised is closed with the snoop job, and the decision then normally
ignores the buffer and uses the LLC or memory copy, because a silent sharer holds nothing
that home lacks. The owner is different. When the timeout ends a snoop job, the tracker
notes it, and in the next pass the decision checks whether the SF owner of the line (state
U or O, looked up again in that pass) is among the cores still listed. If so, its data
counts as promised home and missing, and the poisoned buffer stands for the line. For
example, a ReadShared whose dirty owner stays silent returns poisoned data and puts the
poisoned line into the LLC dirty, and a partial I/O write writes its own bytes and poisons
every chunk that it does not cover completely.

The data array checks both beats of a line before it sends beat 0, so a clean line with
an uncorrectable chunk can be dropped before anything leaves and the tracker refetches it
from memory.

Scrubbing
---------

The RAS unit asks P0 for one scrub pass (kind SCRUB) per set. The pass corrects the SF and
LLC tag words of the set like any other op, and at P4 the tag stage hands the set to the
data array with the mask of valid ways that no tracker has pinned and their dirty bits.
The scrub engine in the data array then reads those ways one beat at a time through the
normal read stages. A beat is normally started only in a cycle in which no demand read
starts and no demand read or fill is queued for its bank. One scrub beat at a time is in
the read stages, and it has a write-back register of its own, which it always finds free.
A beat takes four cycles, so on an idle slice a set with 16 ways to read needs 128 cycles.

Near the DAT egress limit a demand read starts in every other cycle and its second beat
fills the cycle between, so the scrubber would never find a free cycle. A counter
therefore measures how long the current scrub read or scrub write-back has waited. Once it
reaches 8, the next cycle with no second beat and no fill write on the scrub bank goes to
the scrubber, and no demand read starts in it. New fills of that bank are not fetched
while the scrubber waits, so at most two fill writes that were already under way come in
between, and the access gets its cycle at most 8 cycles after the counter ran out (a bound
checked by an assertion). A scrub read can thereby pass demand reads and fills queued for
its bank. That is safe for the same reasons as on an idle bank. A fill decided after the
pass marks its way, and a fill that lands after the read drops the scrub write-back.

Each scrub beat then costs the demand reads one start cycle, which is half a line at the
egress limit. ``bw_llc_hit_scrub`` measures this load in ``make test``. Every set holds two
valid ways, the reads keep egress busy, and the test prints the walk time
(``scrub_walk_loaded``) and the read bandwidth with the scrubber.

The RAS unit asks for the next pass only once the engine reports the end of the current
one, so at interval 0 the walk moves as fast as idle bank cycles and the scrubber's share
allow.

A scrub beat with a corrected error is written back, in a free bank cycle like the write-
back of a demand read. A dirty line with an uncorrectable chunk is written back too, with
that chunk's poison bit set and fresh check bits, so the line stays dirty and the poison
travels with it to the next reader and to memory. A clean line with an uncorrectable chunk
is reported to the RAS unit, which asks for a second pass of the same set with the mask of
ways to drop. The tag stage keeps the tags of the first pass, and the second pass
invalidates a way only if it still holds the same tag, is clean and is not pinned. Tags
are written only under the set interlock, which is why the drop needs a pass of its own.

The interlock is released when the first pass leaves P4, while its data reads are still to
come. A fill, writeback, I/O write or B-error restore decided after that pass can rewrite
a way of the set. The engine watches the P4 fill commands and marks every way of its set
that one reaches. A marked way is not read any more, its write-back is dropped and it is
not reported for a drop. A fill that lands in the bank after a scrub read is caught by the
same row compare that protects demand write-backs.

Latency budget
--------------

The unloaded LLC-hit read with no sharers is budgeted at 13 cycles from REQ flit in to
first DAT flit out, against the specification's 14.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - 0
     - REQ flit at the port
   * - 1 to 2
     - ingress buffer, decode and filter
   * - 3
     - accept and tracker allocation
   * - 4 to 7
     - P1 to P4 (new request bypasses P0 arbitration)
   * - 8 to 11
     - bank port register, bank read and SECDED correction
   * - 12
     - DAT flit built
   * - 13
     - egress register, flit at the port

Throughput
----------

The DAT egress ceiling is 0.5 lines per cycle, so the 0.45 lines per cycle target needs
egress 90% busy with no bubble between lines. The pipeline needs 0.45 ops per cycle (one
pass per hit) and about 16 trackers in use at an occupancy near 35 cycles.

With 32 cores keeping three reads each in flight, 96 reads are outstanding against 64
trackers, so nearly every read is retried once and comes back as a credited resend. Each
line then costs two REQ decisions and two response register cycles (RetryAck and
PCrdGrant), and at the target both the REQ path and the response register are about 90%
busy. Three things keep them from setting a lower rate.

* A grant goes first only after it has lost the response register to requests in four
  cycles in a row. If it went first after one, the REQ path would stop in about an eighth
  of its cycles, the resends queued behind each stop would keep their grant slots longer,
  and all 32 slots would be in use in a tenth of the cycles. ``bw_llc_hit_delays`` gives
  0.446 lines per cycle that way and 0.495 with the four-cycle rule.
* Up to 32 grants can be outstanding. A grant holds its slot and a tracker from the
  PCrdGrant until the resend arrives, which takes about 27 cycles when cores resend 0 to
  20 cycles after the grant and the mesh adds up to 3 cycles each way.
* A new request is accepted beside owed grants while its share or the pool has room for
  all of them. At 96 reads the owed grants always outnumber the free trackers, so this
  changes nothing there, but after a burst it lets new requests in at once instead of
  keeping the retries going (``retry_after_burst_io``).

Atomic contention
-----------------

The chain serializes atomics on one line. An atomic takes its operand while it waits in
the chain, so its step is one lookup pass, one LLC read, the ALU and the final pass. Each
step, from one tracker handing the line on to its successor doing the same with the line in
the LLC and no sharers, is budgeted at 20 cycles, and a chain is at most 64 deep (1,280
cycles).

When the next tracker on the line is also an atomic, a tracker hands the line on as soon as
its final pass has left P3, while its CompData with the old value may still wait for
egress. By then the final pass has queued the LLC write of the result, and the data array
keeps the order of its commands per bank, so the successor's LLC read returns the new
value. The successor sends no CompData until the report of that CompData leaving has
arrived, which keeps the completion order of the line at the ports. We cannot hold a read
that way, because its data can stream from the LLC or come straight from a snoopee, so any
other successor still waits for the CompData to leave.

The step measures 20 cycles at the ports in ``atomic_contention_1``, ``_2`` and ``_4``
(``make test``, the shortest step in the monitor's ``BOUND`` line), which meets the budget.
The cycles go as follows.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - Successor issues its lookup pass
     - LLC read done, line in the buffer
     - 10
   * - Line in the buffer
     - Atomic posted to the ALU
     - 1
   * - Post
     - Done reported, final pass issued
     - 4
   * - Final pass issued
     - Final pass leaves P3, line handed on
     - 4
   * - Hand-over
     - Successor issues its lookup pass
     - 1

The successor issues in the first cycle that the set interlock allows, five cycles after
the final pass, so the hand-over adds nothing beyond the interlock. The CompData leaves 6
cycles after done, outside the step. The ALU reports done as an operation enters its last
stage, when its write is first offered to the line buffer, and the buffer holds every read
of that beat until the write is placed. A write that waits for the shared write slot
therefore delays the LLC write of the final pass, never its value. The first read of the
ALU cannot move up to the cycle of the post, because the LLC fill writes the last beat into
the buffer in that very cycle and the read would return the beat from before the fill.

With four atomics outstanding per core, 128 atomics compete for the line and 64 of them
wait for a grant at any time, so a request waits for about 128 steps whatever the grant
order, and 128 steps of 20 cycles take 2,560 of the 3,000 cycles of the target. The
order then decides how the wait is shared, and there is room for only about twenty grants
to later requests. An order by class alone cannot give that, because with a class drawn per
request one class can hold more of the waiting retries than the others, and its retries
then wait for several turns of the other classes.

We therefore age per class but restart the count only when the class is owed nothing, and
serve the aged classes by the age of their oldest retry. Under contention every class ages
after ``QOS_AGING`` grants, and from then on the retries are granted in the order they were
sent, so a retry is passed by at most ``QOS_AGING`` later ones. To compare ages across
classes, all retries share one queue, and a grant takes its entry out of the middle of the
queue and moves the younger entries up. A queue per class would need an age stamp per entry
that cannot wrap, although a class without room can wait for any number of retries of the
others.

Flow control
------------

Every inbound RSP and DAT flit is consumed at once by a tracker, the back-invalidation
buffer or the drop path, and a REQ flit is accepted, retried or rejected, so ingress
never waits on internal state except while the response register is busy for a cycle or
the completion queue pushes back briefly. Trackers
never need another tracker. Back-invalidations and victims use their own buffers, which
drain through snoop responses and AXI, and those never depend on new requests.

A request is accepted when a tracker is free and its class has room beyond the grants owed
(see doc/interface.rst). The arbiter keeps the owed count of every class and of all classes
in ``vh_arb_owed``, next to the retry queue, and registers two flags per cycle: whether each
class is below its share by more than its owed grants (``accept_own``) and whether the pool
has more free trackers than all owed grants together (``accept_pool``). The request path
then only selects the flag of its class. A grant moves one count from owed to held and
leaves both flags as they are, so only frees, the new acceptance and a counted retry move
them. A retry that would take an overflow count past 256 is not owed, so ``vh_arb_owed``
tells the arbiter when an add is capped.

The grant decision needs to know whether a class may take a tracker, which is its own room
(held below share) or room in the shared pool. Both are registered flags as well, so a grant
starts from flops. Their next values, and the acceptance flags, come from the class counts
before the cycle's changes. Every class count moves by -2 to +2 in a cycle, and the pool use
by -1 to +2. The tracker frees arrive first and are applied to the table of steps. The
reclaim, the new request and the grant class come late, because all three hang on the
request flit through the credited-grant lookup. We work out the pool use, its room and the
acceptance test for each change and let the late change pick one. The owed store likewise
works out the next overflow count of a retry and of a grant apart and leaves only the write
enables to the decision. A grant comes from the queue whenever a class that can take one has
a queued retry, which the per-class levels tell without a search over the entries.

The arbiter holds at most 32 outstanding grants, each in a slot with its own reclaim
deadline. A credited request takes the slot of its requester and class whose PCrdGrant left
first, which a 32 x 32 send-order matrix gives from registers alone, so the order stays off
the ready path. The reclaim pick of the lowest expired slot and of the next one are both
found from registers, and a credited request that takes the lowest one in the same cycle
only switches between them. Taking the lowest matching slot instead would leave the highest one unused
for as long as the requester keeps a few grants, until it was reclaimed although every
resend arrived in time. A slot becomes usable only once its PCrdGrant has been seen on the
RSP port. A resend that took a slot whose PCrdGrant still waited in egress would leave that
PCrdGrant with no tracker behind it, and the requester would then hold a grant that is
never reclaimed, so such a resend is a late grant.

A credited resend can wait in the REQ buffer for hundreds of cycles behind requests whose
RetryAck waits for the response register, so the reclaim deadline cannot be checked when the
resend reaches the arbiter. Ingress reports every credited flit it takes at the port and
every credited flit it drops as malformed, and the arbiter keeps a 4-bit count per requester
and class of credited requests between the port and its decision. A slot whose requester and
class has a nonzero count is not reclaimed. A flit taken at the port reaches the hold flags
of the slots three cycles later, so the deadline check is registered as well and runs two
cycles past the setting, and a resend that arrives at the port by its deadline always holds
the grant. The count
lives per requester and class rather than per request, so no search over the buffer is
needed, and a resend that finds a grant uses it at once, so a hold ends with the decision.

The retry queue (``vh_arb_owed``) holds 128 entries. Once it is full, a retry only adds to a
9-bit overflow count of its requester and class. No retry joins the queue while any overflow
remains, so the queue drains first, and the overflow is then granted by classes in turn and
round robin by node within a class. A requester has at most 256 requests outstanding, so the
count never saturates, and recording a retry never stalls the REQ path. A lost retry would
leave its requester waiting for a grant that never comes, so none is ever dropped.
