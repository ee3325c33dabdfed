Design review
=============

The plan had two reviews before any RTL was written, both against the requirements and
the plan alone. A fault is listed only with a concrete case that shows it, and the second
review added six cases. Every row names the test or run that covers it, with its result
from ``make test``, ``make model`` or ``make synth``. Test names refer to the test plan in
the verification document.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 12 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Core 3 misses everywhere and is written into the SF as owner while its memory data
       is still on the way. A miss in the same full SF set picks that line as victim and
       back-invalidates core 3, which holds nothing yet. The fill then lands and core 3
       writes an unlisted line, so core 9 later reads stale memory.
     - data corruption
     - A way is pinned from its tracker's lookup until the tracker frees, and a pinned way
       is never a victim.
     - ``fill_full_set``, pipeline model, ``unit_sf``: all pass
   * - 2
     - A request for line V passes the back-invalidation check at dispatch, waits at P0
       behind the set interlock while the op ahead moves V into the back-invalidation
       buffer, then misses V and reads memory while V's dirty copy is still being
       recalled.
     - data corruption, two writers
     - The back-invalidation buffer is checked in P3, after the interlock, including the
       entry being inserted in P4; a match replays the op.
     - ``bi_victim_req``, pipeline model: both pass
   * - 3
     - Owner A in M sends WriteBackDirty while B's forwarding snoop is ahead of it. A
       forwards and answers WriteBack-pending, its later writeback data is marked invalid
       and dropped, and the only dirty copy is lost. In the clean variant an owner in E
       has sent Evict, the forwarding snoop finds nothing and B waits for ever.
     - lost write, hang
     - A dirty snoopee that does not keep O also sends its data home with pass-dirty and
       the slice allocates it dirty in the LLC. A forwarding snoop answered without
       forwarding makes the slice supply the data.
     - ``wb_cross_snoop``, message model: both pass
   * - 4
     - Two cores share V and an I/O agent writes V with WriteNoSnp. Only a dirty owner was
       snooped, so both cores keep stale copies.
     - stale data
     - WriteNoSnp invalidates every listed holder and the SF entry ends I.
     - ``io_write_shared``: passes
   * - 5
     - A dirty LLC victim is written with AWID 3, then a WriteNoSnp to the same line misses
       and is written with AWID 4. AXI may complete them in either order and leave the
       older data in memory.
     - lost write
     - A write to a line with an unacknowledged write-queue entry waits for that entry's B,
       as a read does.
     - ``victim_then_io_write``, ``unit_mem``, pipeline model: all pass
   * - 6
     - A in O and B in S. A writes back and the LLC holds V dirty. B's WriteBackClean hits
       and rewrites the way clean, so V is later dropped as a clean victim.
     - lost write
     - On a writeback hit the new dirty bit is the old one OR the writeback's, and a clean
       writeback that hits writes nothing.
     - ``wb_dirty_clean``, ``unit_llt``: both pass
   * - 7
     - Tracker 5 times out on memory and is reused. Its new read has the same AXI ID, so the
       old read's beats are taken as the new line, and the abandoned read pushes the slice
       past 48 outstanding reads.
     - wrong data, limit exceeded
     - The AXI read ID is a read slot that retires only on RLAST. A timed-out tracker
       detaches and late beats are dropped and logged.
     - ``mem_timeout_reuse`` passes, with the AXI outstanding assertions on
   * - 8
     - A grant's reclaim timer expires while its PCrdGrant still waits for egress credit, so
       the legal credited resend meets "credited without a grant" and gets poisoned data.
     - poison on good traffic
     - The reclaim timer starts when PCrdGrant leaves egress, and a credited request with no
       live grant is handled as a new request and logged as a late grant.
     - ``unit_arb`` (reclaim with RSP egress held) and ``grant_reclaim_no_credit``
       (reclaim and late resend without egress held): both pass
   * - 9
     - A dirty victim's AXI write gets SLVERR, the slot frees, and a later read returns the
       old memory value as good data.
     - stale data, lost poison
     - On a B error the line goes back into the LLC dirty and fully poisoned (see second
       review case 1 for held reads).
     - ``axi_berr_victim``: passes
   * - 10
     - With poison bits and strobes stored outside SECDED, one upset clears a poison bit.
     - silent corruption
     - Each 64-bit chunk is coded together with its poison bit, and in the line buffers also
       with its 8 strobes.
     - ``poison_bit_upset``, and ``unit_dbuf`` for single and double errors in the line
       buffers: both pass
   * - 11
     - P3 had to correct 16 state words, count 32-bit vectors, find a minimum over 16 ways,
       merge pseudo-LRU and pins, and feed the decision table, about 2.75 to 3.6 ns against
       2.5 ns.
     - misses 400 MHz
     - The sharer class and the syndrome flag are computed in P2, so P3 picks among 2-bit
       classes.
     - ``make synth``: no failing endpoint in the last full-size run (README)
   * - 12
     - Two banks return beats in one cycle into one buffer, or a bank return meets an
       inbound DAT beat that must be taken at once.
     - lost data, blocked ingress
     - One shared read-return bus with the destination booked at launch, and two write
       ports on the line buffers.
     - Bound assertion on the buffer ports, on in ``bank_mix`` and ``random_sets4``, which pass
   * - 13
     - Deep atomic chains: 64 trackers on one line plus retried requests, while the budget
       assumed a chain of 32.
     - misses 3,000 cycles
     - A per-step budget of 20 cycles, chains of at most 64, grants in retry order.
     - ``atomic_contention_1``, ``_2``, ``_4``: all pass

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 12 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A dirty LLC victim is being written to memory and a ReadShared of the same line is
       held behind it. B returns SLVERR. The plan puts the poisoned line back into the LLC
       but also releases the held read, which fetches the old value without poison and
       grants E while the LLC holds the line dirty.
     - stale data, broken invariant
     - On a B error, held reads are answered from the slot's data with every chunk poisoned
       and dirtiness passed (UD). The line goes back into the LLC only when no read or write
       of it is held.
     - ``axi_berr_victim`` (with and without a held read): passes
   * - S2
     - A double-bit error hits the SF tag word of a line held M by core 3. The way is
       invalidated without a snoop, core 7 then gets the line from memory, and two cores
       can write it.
     - two writers
     - The SF tag word is stored twice in separate macros, each with SECDED. With one copy
       bad, the tag is rebuilt from the other, so the entry and its sharers stay intact. Only
       when both copies are bad is the way lost, which is logged as uncontained.
     - ``unit_sf`` (tag copy recovery), ``sf_tag_copy_error`` (one copy bad) and
       ``sf_tag_double_error`` (both bad, seeds 1 and 2): all pass
   * - S3
     - A back-invalidation whose snoop response is lost never retires. Requests for the line
       wait for ever, and after eight such losses every SF miss that needs a victim replays
       for ever.
     - hang
     - Each back-invalidation entry has a timeout. On expiry it is logged and the unanswered
       cores stay listed for the line in the SF.
     - ``unit_sf`` (back-invalidation timeout), ``bi_lost_response``: both pass
   * - S4
     - A partial I/O write to a line found only in memory, with chunk 0 poisoned, had
       nothing to merge with and would overwrite the other bytes or clear the poison.
     - data corruption, lost poison
     - A partial write that misses everywhere reads the line from memory, merges the bytes
       and the poison in the tracker's buffer, and writes the full line.
     - ``io_partial_write_miss_poison``: passes
   * - S5
     - With four atomics per core, round-robin grants let the last core's last request wait
       about 3,520 cycles, because each core gets one grant per 32.
     - misses 3,000 cycles
     - Retried requests are granted in retry order within a QoS class, and a class that
       has been passed over ``QOS_AGING`` times is served by the age of its oldest retry, so
       a waiting retry is passed by at most ``QOS_AGING`` younger ones.
     - ``atomic_contention_4``, ``atomic_contention_classes``, ``unit_arb``, the ``vh_arb``
       proof: all pass. ``atomic_mix_*`` pass at the reset registers, and three of them with
       ``QOS_AGING`` at 255 are known issues
   * - S6
     - Core 2 sends WriteBackDirty, then its SF way is evicted and core 2 answers the
       back-invalidation with WriteBack-pending. The writeback later finds core 2 unlisted
       and is logged as a violation, although the race is legal.
     - false error log
     - The slice counts WriteBack-pending answers to back-invalidations per core. An
       unlisted writeback or Evict from a core with a nonzero count completes normally,
       drops its data and decrements the count.
     - message model, ``wb_cross_back_invalidation``: both pass

Faults found in the built design
--------------------------------

These faults were found by tests and by reading the design once the slice ran end to
end, and B8 by the message model. The fixes change the architecture in places (the hand-on
rule, the retry overflow, the reinstall pass and its state), and those changes have had no
independent review.

.. list-table::
   :header-rows: 1
   :widths: 4 36 12 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - An atomic's CompData waits for DAT credit while the next tracker on the line,
       already handed the line, sends a ReadNoSnp's CompData first.
     - order broken
     - A tracker hands its line on only once its completion flit has left for egress. An
       atomic followed by another atomic hands it on earlier, and the successor then holds
       its CompData until the one ahead has left.
     - ``malformed_mix_qos0``, ``atomic_then_mixed``, ``atomic_contention_*``, ``unit_trk``:
       all pass
   * - B2
     - Forty requesters in class 0 with several reads each fill the 128-entry retry queue,
       the REQ path stalls, and a credited resend waits behind it until its grant is
       reclaimed.
     - hang until reclaim
     - Retries past the queue go to a per-requester overflow count, granted round robin
       after the queue drains, so recording a retry never stalls.
     - ``retry_qos0_4``, ``retry_mixed_extreme``, ``unit_arb``: all pass
   * - B3
     - A writeback, I/O write or back-invalidation whose data never comes is closed by the
       timeout, but the line keeps its old value without poison.
     - data corruption
     - The timeout closes the buffer, which fills every missing chunk with poisoned zeros
       and reports done, and the owner goes on as if the data had arrived.
     - ``missing_write_data``, ``missing_snoop_data_bi``, ``unit_dbuf``: all pass
   * - B4
     - A DAT beat queued inside the line buffers lands in a buffer that was freed and
       handed to a new tracker meanwhile.
     - data corruption
     - Queued beats are checked against the buffer's current arm when they are written.
     - ``extra_beats``, ``unit_dbuf``: both pass
   * - B5
     - After a B error, a held read is answered UD while the line also goes back into the
       LLC dirty.
     - two dirty copies
     - A held read granted UC takes the line, and the LLC restore is skipped; otherwise the
       restore owns it.
     - ``axi_berr_held_read``, ``unit_mem``: both pass
   * - B6
     - A back-invalidation entry whose core never answered waits for traffic in its set to
       reinstall that core, so an idle set holds the entry.
     - buffer held
     - The entry asks P0 for its own reinstall pass.
     - ``bi_lost_response``, ``unit_sf``: both pass
   * - B7
     - An RSP flit with an unknown opcode is dropped without a log entry.
     - unlogged input
     - Every inbound channel checks source and opcode and logs each drop in its class.
     - ``rsp_unknown_opcode``, ``unit_ing``: both pass
   * - B8
     - Core 1 holds a line SD and core 2 SC. A back-invalidation takes core 1's dirty data
       home while core 2's snoop is lost, and at the timeout core 2 is reinstalled as owner
       in U. A ReadUnique then takes core 2's clean copy and the dirty LLC copy is dropped.
     - lost write
     - The silent cores go back as sharers with no owner when dirty data came home or was
       promised, or the LLC holds the line dirty.
     - ``bi_timeout_dirty_home``, ``unit_sf``, ``unit_llt``, message model: all pass
   * - B9
     - A CompAck from a core other than the requester, carrying the requester's htid, is
       taken as the requester's.
     - early hand-on
     - A CompAck must come from the tracker's requester, otherwise it is dropped as
       ``ACK_STRAY``.
     - ``compack_wrong_node``, ``unit_trk``: both pass
   * - B10
     - The memory fill of a partial write is closed by the tracker timeout, and the line is
       written with neither the fill nor poison.
     - data corruption
     - The line buffer fills the missing beats poisoned and drops the late ones, and the
       tracker's final pass writes the merged line.
     - ``fill_closed_by_timeout``, ``unit_dbuf``: both pass

Faults from the known-issues list
---------------------------------

These rules came from the faults left on the known-issues list when the slice first ran
every feature, except C22 and C23, which were found by reading the design. Unless a row says
otherwise, its test fails on the design without the fix. Like the rows above, they have had
no independent review. The results are those of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 4 36 12 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Core 1 holds a victim line dirty and answers its back-invalidation with both SnpData
       beats but a SnpResp in an undefined state, which is dropped. The data is the only
       copy and never reaches the LLC or memory.
     - lost write
     - When the entry's timeout ends the job with no SnpResp that promised data, it closes
       its line buffer and writes any data it holds into the LLC dirty, a missing chunk
       poisoned. The dropped SnpResp is logged ``RSP_STRAY``.
     - ``bi_dropped_resp_data``, ``bi_data_uncounted_resp``, ``unit_sf``: all pass
   * - C2
     - Core 2 holds a line SD and core 1 SC, and both ignore the back-invalidation. The
       reinstall makes core 1 owner, so a later ReadUnique is granted UD without a snoop to
       core 2's dirty copy.
     - two writers, lost write
     - The reinstall names as owner only the evicted entry's owner, when it did not answer.
       Every other silent core goes back as a sharer. A reinstalled owner stays in the
       sharer vector.
     - ``bi_timeout_dirty_owner``, ``bi_reinstall_dirty_high``, message model: all pass
   * - C3
     - A partial I/O write snoops the line's owner, which answers only after the tracker
       timeout. The write merges into the stale memory copy without poison.
     - data corruption
     - When the owner the SF listed did not answer a timed-out snoop, its data counts as
       promised home and missing, so the home copy is poisoned. A silent sharer that is not
       the owner leaves the LLC or memory copy in use.
     - ``snp_data_timeout_owner``, ``snoop_timeout_owner``, ``snoop_timeout_sharer`` and
       ``snp_data_timeout_clean`` pass against the monitor's own timeout model
   * - C4
     - A victim write fails with a B error and its restore pass is replayed. A read of the
       line in that gap is granted UC while the LLC is about to hold the line dirty.
     - stale data
     - The tracker keeps the line of a replayed restore pass, and every request to it
       replays until the pass has run.
     - ``axi_berr_restore_replay``: passes
   * - C5
     - A specification that allows a core in SD beside a clean LLC copy, which the message
       model forbids, lets a read served from the LLC return stale data.
     - stale data
     - A valid LLC copy, clean or dirty, means no core holds the line in UC, UD or SD. The
       RTL needed no change.
     - message model, ``sd_beside_clean_llc``: both pass
   * - C6
     - ``QOS_AGING`` written 0 lets the highest class win every grant, and a
       ``GRANT_RECLAIM`` below the resend time reclaims every grant before it is used.
     - starvation
     - A write of 0 to ``QOS_AGING`` stores 1, and a write below 0x100 to
       ``GRANT_RECLAIM`` stores 0x100. A queued retry whose class has room sees at most
       ``QOS_AGING`` grants to younger retries, which a bound assertion checks.
     - ``qos_aging_zero``, ``qos_aging_zero_load``, ``unit_regs``, ``unit_arb``, and the
       ``vh_arb`` proof with the shares and ``QOS_AGING`` free to change: all pass
   * - C7
     - With 32 cores reading LLC hits at the egress limit, the scrubber's data reads find no
       free bank cycle and the walk stops.
     - lost scrub coverage
     - A scrub access that has waited 8 cycles takes the next bank cycle that no second
       beat or fill uses, so a walk ends within a stated bound.
     - ``bw_llc_hit_scrub``, ``unit_lld``: both pass
   * - C8
     - A demand read finds an uncorrectable chunk in a dirty LLC line and returns it
       poisoned, but leaves the bad check bits in the array. A clean line seen by both the
       scrubber and a demand read is counted twice.
     - unlogged error, double count
     - The read writes the beat back with the chunk poisoned and good check bits. The
       read-return path remembers the last four clean beats it reported.
     - ``lld_dirty_ue_read``, ``llc_dirty_ue_demand``, ``lld_clean_ue_once``,
       ``llc_clean_ue_once``: all pass
   * - C9
     - WrData of a writeback, an I/O write or an atomic, or SnpData, arrives from a node
       other than the expected one and is merged into the line.
     - data corruption
     - Every line-buffer arm carries its expected sender. A beat from any other node is
       dropped and logged ``DAT_STRAY``.
     - ``dat_wrong_node``, ``stray_wrong_node_wb``, ``_io``, ``_amo``, ``_snp``,
       ``unit_dbuf``: all pass
   * - C10
     - A victim write fails with a B error, and before its B response the line's sharer
       upgrades, writes the line and writes it back into the LLC. The restore pass then puts
       the older failed line over the newer one, fully poisoned.
     - lost write
     - A restore pass that finds the LLC holding the line dirty, or the SF naming an owner,
       writes nothing and frees its write-queue slot.
     - ``berr_newer_writeback``, ``berr_newer_upgrade``, ``berr_newer_io_write``,
       ``unit_trk``, ``unit_mem``: all pass
   * - C11
     - A core holds several grants of one class and resends within time, but each credited
       request takes the lowest grant slot, so the newest grant is never used, is reclaimed,
       and a later credited request gets RetryAck.
     - retried request refused
     - A credited request takes the grant of its requester and class that left the slice
       first.
     - ``unit_arb``, ``malformed_mix`` seeds 4, 12, 22, 30, 32 and 47 of the sweep: all pass
   * - C12
     - A victim write fails with a B error, and before its B response the line's only
       sharer upgrades and is granted UC. The restore pass yields to the new owner, whose
       clean copy is then the only good one, and a silent drop of it leaves the line as the
       failed write left memory, without poison.
     - lost write
     - While a write of the line is in the write queue, a grant that makes a core the owner
       is UD unless its data is read from memory.
     - message model, ``berr_upgrade_owner_dirty``, ``berr_uc_silent_drop`` (seeds 1 to 4),
       ``unit_trk``: all pass
   * - C13
     - Two victim writes of different lines fail, and the restore pass of the first is
       replayed. If the second restore passed P3 meanwhile, the tracker's one held-restore
       line would follow it, and a read of the first line could be granted from memory
       before the first restore ran.
     - stale data
     - No change. P0 takes a restore pass from the write queue only after the previous one
       has passed P3 without a replay, so one restore is in flight at a time. The tracker
       checker asserts it (``a_restore_single``).
     - ``berr_two_restores`` and every top-level test with the checker bound: all pass
   * - C14
     - A demand read finds bad beats in a dirty line while its bank is busy with the next
       reads. The write-back register is still full, so the second write-back is dropped,
       and a later read counts and logs the same error again. A read of a beat whose
       write-back has not yet reached the bank also reports the error a second time.
     - double count
     - Write-backs wait in a four-entry queue, and no demand read starts while it holds an
       entry. A beat read while a write-back of it is still to be written reports nothing.
     - ``unit_lld``, ``lld_ue_scrub_demand``: both pass
   * - C15
     - A tracker times out while both beats of its memory read wait in the return queue for
       the egress. The queue drops them at its head and nothing is logged, although the
       specification logs every late beat.
     - unlogged drop
     - A beat dropped from the return queue is logged ``AXI_LATE`` with its own line,
       tracker, RID, RRESP and RLAST, and RREADY is low in that cycle. A beat that R
       delivers after the timeout is logged on its own too, not only at RLAST.
     - ``unit_mem``: passes
   * - C16
     - A memory beat that the line buffers drop is logged with address, RID and RRESP 0,
       so an error response on it is lost from the record.
     - incomplete record
     - The memory return carries the line, RID, RRESP and a served flag of every beat, and
       the line buffers log them.
     - ``unit_dbuf``: passes
   * - C17
     - The dirty owner of a line never answers the SnpCleanShared of an I/O agent. The
       tracker timeout closes the request with Comp OK and nothing written, so the agent
       takes memory as current while the only current copy is still in the core.
     - stale data
     - When the timeout leaves the owner's dirty data unwritten (no answer, or data promised
       home and missing), the CleanShared completes with Comp DERR. Nothing is written, the
       SF entry stays as it was and the timeout is logged ``TRK_TIMEOUT``.
     - ``clean_shared_owner_timeout``, which takes only DERR, with the reference monitor
       expecting DERR as well: passes
   * - C18
     - Core 1 answers a back-invalidation with only the first SnpData beat and a SnpResp in
       an undefined state. The line goes into the LLC with chunks 4 to 7 poisoned, but
       nothing reports that the slice made the poison.
     - unlogged error
     - A closed line buffer whose dirty line goes into the LLC logs ``UNCONTAINED`` with the
       line address and the entry, after the entry's ``BI_TIMEOUT`` record. Data promised
       home and still missing at the second timeout logs the same record.
     - ``bi_half_data_uncounted_resp`` (one record counted and logged),
       ``missing_snoop_data_bi``, ``unit_sf``: all pass
   * - C19
     - With ``BI_TIMEOUT`` at 0 a back-invalidation job could time out a cycle after it
       started, before its snoops had left. In a full set every reinstall then evicts
       another line whose back-invalidation times out too, and requests to the set replay
       without bound.
     - starvation
     - A back-invalidation times out on the limit-th tick, and a write of less than 3 to
       ``BI_TIMEOUT`` stores 3, so a job lasts at least two full ticks. The storm stays
       possible when a SnpResp comes later than (B - 1) x D cycles after the job start.
     - ``unit_regs``, ``unit_sf``, ``bi_lost_response``, ``bi_storm_min_timeout`` and
       ``bi_storm_reset_timeout`` (silent and slow cores, 256-cycle tick): all pass
   * - C20
     - A ReadShared miss streams beat 0 from memory to the requester, and the tracker
       timeout fires before beat 1. The close sends the whole line as poisoned zeros, so
       the requester gets beat 0 twice. When both beats leave in the cycle of the timeout
       or the next, it gets the whole line and then the zero line as well.
     - protocol error
     - The completion generator notes per tracker which streamed beats have left, and the
       close sends only the others (a poisoned zero beat 1, or nothing). The checker
       asserts that no beat of a line is loaded twice (``a_beat_once``). It takes a
       tracker's next line to start with the first header after its last beat, because a
       tracker writes a header for every CompData line, so a testbench that drives the
       completion generator gives every line its own header.
     - ``unit_cmp``, ``unit_dbuf``, ``axi_late_detached`` and ``axi_late_rresp``: all pass.
       The testbench node takes memory's beat 0 with a poisoned zero beat 1 as a timeout
       line
   * - C21
     - A CleanShared takes the dirty owner's data home and leaves the owner in UC, and the
       memory write of that data gets a B error. The restore pass finds the owner and
       yields, so the owner's clean copy is the only good one, and a silent drop of it
       leaves the line as the failed write left memory, without poison.
     - lost write
     - After the B error the CleanShared sends the owner it left in U SnpUnique before its
       Comp, and dirty data that comes home goes into the LLC. The restore pass of a failed
       write waits until the tracker that waited for the write has freed, so it finds no
       owner and puts the line back poisoned.
     - message model, ``berr_clean_shared_drop``, ``unit_trk``, ``unit_mem``: all pass
   * - C22
     - Core 0 answers the back-invalidation of line A only after its job timed out. The
       entry has meanwhile freed three times, and its fourth job snoops core 0 about line
       D with the same 2-bit generation. The late SnpResp carries that job's htid, so it is
       taken as core 0's answer for D, and the SF drops core 0 while it still holds D. When
       core 0 holds D dirty, its SnpData for D then arrives as a stray and is lost.
     - lost write, two writers
     - When the timeout ends a job, every core that was sent its snoop and has not answered
       owes a SnpResp with that job's htid until the SnpResp arrives, however late. No
       SnpCleanInvalid goes to a core that owes its htid, and a victim takes an entry and
       generation that none of its holders owes. The SF checker asserts that no job includes a core
       that owes its entry and generation (``a_job_skips_owed``), and a checker on the
       slice ports that no such snoop leaves (``a_bi_snoop_unowed``).
     - ``bi_late_answer_reuse``, ``bi_late_resp_reuse`` (seeds 1 and 2),
       ``bi_storm_min_timeout``, ``bi_storm_reset_timeout``, ``unit_sf`` (a core that
       still owes after 200 ticks, and a victim held by a core that owes every generation
       replaying until it answers): all pass
   * - C23
     - The only sharer of a line whose victim write later fails upgrades to UD and writes
       the line. The SF evicts the line and the core does not answer the
       back-invalidation. The B error comes meanwhile, and the restore pass finds no SF
       owner and no LLC copy, so it writes the failed line dirty into the LLC. The timeout
       then reinstalls the core as a sharer only, beside the dirty LLC copy, while it holds
       UD, and a read from another core gets the failed line from the LLC.
     - stale data, two dirty copies
     - The restore pass replays while its line is in the back-invalidation buffer and
       checks the line once the entry has finished. An owner that answers with data puts
       the line into the LLC dirty, and a silent one goes back into the SF as owner, so the
       pass yields to either, and a line that only sharers held is still put back. The
       tracker checker asserts that no restore decides while its line is in the buffer
       (``a_restore_after_bi``).
     - ``berr_restore_bi_owner``, ``unit_trk`` (restore passes that meet their line in the
       buffer): both pass
   * - C24
     - The mesh returns the only credit of a channel in the first cycle after ``rst_n``
       rises. The egress counter is still held by the internal reset, which is released two
       edges later, so the credit is lost and the slice never sends on that channel again.
     - hang
     - The egress credit counters are reset by ``rst_n`` itself and count from the first
       edge at which it is high, so ``rst_n`` is timed as a synchronous input. The egress
       checker asserts every credit step from that edge on, and the egress proof lets the
       mesh return credits under the internal reset.
     - ``reset_credit`` (a credit pulse on each channel at each of the first four edges,
       one credit per channel), ``reset_flit_no_credit``, and the proof of ``vh_egr_chan``,
       which fails with the counter on the internal reset: all pass. With the counters on
       the internal reset, ``reset_credit`` fails in its first case (a ReadUnique never
       completes)
   * - C25
     - An I/O agent sends CleanShared for a line that core 0 holds in M. Core 0 answers UC
       with data promised home and sends only its first SnpData beat. The tracker timeout
       closes the buffer, and the CleanShared writes nothing, so memory keeps the old line
       without poison while core 0 holds the only current copy clean and may drop it.
     - stale data
     - The commit pass writes the line to memory whenever the owner promised dirty data,
       the beats that came with their data and every missing chunk poisoned, and the Comp
       carries DERR. The tracker checker asserts the write (``a_clean_dirty_written``).
     - ``clean_shared_half_data``, ``clean_shared_owner_half_data``, the ``clean_shared_*``,
       ``berr_*``, ``io_*``, ``missing_*`` and ``extra_beats`` tests: pass.
       ``clean_shared_half_data`` has not been run on the design without the fix
   * - C26
     - LLC returns and inbound DAT beats for the line buffers come in every cycle, and the
       free inbound beat takes the half that a waiting memory return needs. The memory
       return, and an ALU result behind it, wait for as long as that traffic lasts.
     - unbounded wait
     - The shared memory and ALU slot goes ahead of the inbound queue after 4 refused
       cycles, and when an LLC return bound to the same half still blocks it, reads into the
       line buffers are held at the bank scheduler until it lands. The slot is refused at
       most 11 cycles in a row and each of its two writers at most 23, which the line buffer
       checker asserts, and the LLC checker asserts that no held read starts.
     - ``unit_dbuf`` (the worst mix, with fills in both halves and in one half),
       ``unit_lld`` (random holds), ``dbuf_shared_mix`` (seeds 1 and 2),
       ``lat_llc_hit``, ``bw_llc_hit``,
       ``atomic_contention_1`` and ``_2``, ``random_sets4`` and ``random_sets64``: pass
   * - C27
     - Core 0 goes silent while its lines fill an SF set and other cores keep reading into
       the set. Its back-invalidations time out, so core 0 owes every generation of the
       offered entry and no unpinned way fits the offer. The way pick then walks the
       pseudo-LRU tree with no candidate, and the walk can end on a way pinned by a fill
       that is still on its way to its requester.
     - lost fill
     - When no unpinned way fits, the pick falls back to every unpinned way, so the victim
       replays on ``sf_p3_bi_full`` as any victim that does not fit. The SF checker's copy
       of the owed vectors drops a fenced core, as the buffer does, because a job may list
       that core again once its debts are cancelled.
     - ``fence_silent_storm``, which stops on ``a_p3_victim_unpinned`` without the fix, and
       ``unit_sf`` (the tree's own way pinned beside a victim of an owing core): pass

Failed-node review
------------------

The fence for nodes that never answer had a review of its own, against the requirements
and the specification. It looked at traffic in flight at the
fence, limit settings and register writes, and the budgets. The review kept two parts of
the plan as they were: ending every hold at the fence is a compare of one node against the
debtors of 64 trackers and 8 back-invalidation entries and fits in a cycle, and the
completion bound gains the fence term F. The faults it showed are below. Besides the row
tests, ``fence_silent_storm`` runs a core that stops answering for good on a full SF set
under random traffic, and ``fence_timeouts_64`` has all 64 trackers owed by one silent
core. ``fence_silent_storm`` found the pinned-way victim of row C27. Every row's test but
that of row 24 fails on the design without its fix.

.. list-table::
   :header-rows: 1
   :widths: 4 36 12 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 14
     - Core 3 holds X in M and stops answering while the forwarding snoop of core 7's
       ReadShared waits for it. Core 3 is fenced for an older debt, the job counts it as a
       sharer that answered without data, and core 7 gets CompData SC from memory, which is
       stale. A back-invalidation of such a line frees without filling the LLC.
     - stale data
     - A fenced core that the job names as owner (U or O) counts as having promised its
       data home and sent none, so the missing-owner rule poisons the line and the job is
       logged ``FENCED_OWNER``. Only a fenced sharer counts as answering I without data.
       This holds for jobs in flight at the fence as well as later ones.
     - ``fence_dirty_owner_inflight``: passes
   * - 15
     - Cores 3 and 9 share X. Core 9's ReadUnique snoops core 3, which invalidates but
       answers after the timeout and so stays listed. Core 9 writes X. Core 3's late
       SnpResp then arrives, so it owes nothing, and its Upgrade of X passes as a listed
       sharer. Core 9 is invalidated without sending its data and core 3 gets Comp without
       data.
     - lost write
     - The distrust is kept on the line, not on the node. A job that ends with a listed
       core unanswered marks the SF entry unconfirmed, and while the mark is set an Upgrade
       or ExclStore from a listed core is served as ReadUnique, with data. A job that
       snoops every listed core and gets all its answers clears the mark.
     - ``ucl_upgrade_retried``, ``ucl_upgrade_chained`` and ``snp_late_random`` (late
       answers also on lines where the late core has a request in flight): all pass
   * - 16
     - Core 3 owes a SnpResp for Y and holds X in SD beside sharer 5. If every Upgrade of a
       core that owes were served as ReadUnique, core 3's Upgrade of X would get memory
       data older than its own copy, and the core would overwrite its dirty bytes.
     - stale data
     - Only unconfirmed lines convert. A requester that the SF lists as owner is snooped
       with SnpUnique, as an atomic's owner is, and its dirty data is granted back UD, or
       the grant is poisoned when no data comes.
     - ``ucl_owner_upgrade`` (confirmed line, owner sending its data, owner holding it
       back): passes
   * - 17
     - The fence limit equals a short legal ``TRK_TIMEOUT``. A core that answers in 30
       cycles, or one whose snoop waited for link credit, is fenced, its requests are
       dropped and its live SC copy is no longer listed.
     - lost requests, two writers
     - ``FENCE_LIMIT`` is a register of its own, in ticks of 256 cycles, and a write of
       less than 64 stores 64, so no node is fenced sooner than 16,129 cycles after it
       starts to owe. A debt starts only at a timeout, never before the snoop or DBID
       response has left the slice, and a fence clock takes its limit when it starts, so a
       write changes only later clocks. Requests of a fenced node get the error completion
       of a malformed request.
     - ``fence_limit_floor`` (answers 80 cycles inside the smallest limit, once after
       their snoop waited 20,000 cycles in egress), ``fence_limit_lowered``: both pass
   * - 18
     - Core 3's promised SnpData for X is late. Its tracker frees, because only SnpResp
       debts held it, and after four more frees generation 0 serves an atomic on Z, owned
       by core 3. X's late beats are taken as Z's data. Late WrData and back-invalidation
       generations have the same hole.
     - silent corruption
     - A tracker or back-invalidation generation is kept from reuse while any node owes it
       data as well as a SnpResp. The fence bounds the hold.
     - ``fence_late_data_reuse`` (SnpData and WrData held until four writebacks wait for
       the tracker), ``fence_late_data_fenced`` (the same beats sent after the fence), and
       the ``late_pay_*`` sweeps, in which no node that answers late may be fenced: all pass
   * - 19
     - Core A holds the lines of a full SF set in M, and its SnpCleanInvalid reaches it only
       after ``BI_TIMEOUT``. A is put back as owner, then answers I with its dirty data,
       which is dropped as a stray. A later ReadNoSnp finds A empty and returns memory's
       older copy. A CleanShared whose owner answers after the tracker timeout loses the
       cleaned line in the same way once the owner drops its clean copy.
     - silent corruption
     - A CleanShared whose owner never answered writes the line to memory with every chunk
       poisoned and completes DERR. A back-invalidation entry whose owner has not answered
       at the job end waits one more ``BI_TIMEOUT`` run with its buffer armed, takes the
       owner's late SnpResp and data in that run, and otherwise fills the line into the LLC
       dirty and poisoned and keeps the silent owner listed as owner.
     - ``clean_shared_late_owner``, ``bi_late_owner``, ``bi_late_reader_waits``,
       ``bi_silent_owner_fill``: all pass
   * - 20
     - A dirty owner is fenced while its back-invalidation waits, forwards UD to a
       requester that is fenced before the SnpResp, or sends its line home for a fenced
       agent's partial write. Each line ends with memory's older copy and no poison.
     - silent corruption
     - A fenced pass whose job forwarded dirty data to the requester or brought it into a
       buffer that may hold the requester's bytes puts the line into the LLC poisoned. A
       back-invalidation whose owner is fenced ends its data run with the close and fills
       the line into the LLC poisoned.
     - ``fence_fwd_owner_lost``, ``fence_write_owner_lost``, ``fence_bi_owner_lost``: all
       pass
   * - 21
     - Cores S and L share X. O's ReadUnique finds L late, so O is owner beside L. R's
       ReadUnique snoops both, O answers I with dhome clear at once and L is late again.
       The timeout closes the owner's data arm as missing and records a debt that nothing
       pays, and O is fenced 16,400 cycles later.
     - false fence, lost requests
     - An owner whose SnpResp comes with dhome clear owes no data and is not waited for, in
       tracker jobs and back-invalidations alike.
     - ``owner_debt_clean_answer``, ``owner_debt_random``: both pass
   * - 22
     - The mesh holds the slice's DAT or RSP credit past the tracker timeout. The timeout
       replaces a memory beat already taken from R with poison, frees the tracker before the
       CompData left, or closes the WrData wait of a write whose CompDBIDResp has not left.
     - poisoned good data, early free
     - A wait opens only when the slice's own message has left, a streamed read is complete
       when R gives its last beat, and a completion waiting for credit is no outside wait.
     - ``credit_wait_read``, ``credit_wait_comp``, ``credit_wait_dbid``,
       ``answer_race_read``: all pass
   * - 23
     - SNP credit is 0 when a ReadUnique snoops two sharers. The timeout aborts the job, and
       only the snoop already in the egress register ever leaves, so one sharer keeps SC
       beside the new UC owner.
     - two writers
     - An aborted job still sends its unsent snoops, and their answers are strays.
     - ``snoop_abort_credit``: passes
   * - 24
     - An answer reaches the port a few cycles before the tracker or back-invalidation
       timeout acts, is taken, and the timeout is logged as well.
     - wrong log, wrong error
     - The tracker hears R beats and B responses in time, and a SnpResp or DAT flit at the
       port holds its tracker's due timeout for 8 cycles until the report of the flit
       arrives. A back-invalidation entry logs ``BI_TIMEOUT`` when its job ends with a core
       unanswered, not when its timer runs out, so an answer taken before the abort cancels
       the timeout.
     - ``answer_race_read``, ``answer_race_clean_shared``, ``answer_race_wrdata``,
       ``answer_race_bi``, ``answer_race_snoop``: all pass
