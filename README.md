# Vergennes-HN

Vergennes-HN is one slice of the directory home node of a 32-core server processor. It is
the point of coherence for the lines that hash to it, with a 16,384-entry snoop filter
holding precise sharer vectors, a 1 MB 16-way LLC slice, 64 transaction trackers, direct
cache-to-cache and memory-to-requester transfer, far atomics, SECDED on every array, a
256-bit AXI4 master to memory and an APB4 register port. The RTL is Verilog-2005 with
bound SystemVerilog checkers, and the testbench is SystemVerilog.

```
   mesh in: REQ RSP DAT SNP                                mesh out: SNP RSP DAT
        |    |   |   |                                          ^   ^   ^
   +----v----v---v---v----+                                +----+---+---+----+
   | vh_ing               |                                | vh_egr          |
   | credits, decode,     |                                | credit counters |
   | malformed filter     |                                +----^---^---^----+
   +--+-------+------+----+                                     |   |   |
      | REQ   | RSP  | DAT                               vh_snp-+   |   |
   +--v-----+ |  +---v-------+                                      |   |
   | vh_arb | |  | vh_dbuf   |<--> vh_amo          vh_cmp (RSP, DAT)+---+
   | retry, | |  | line bufs |-------------------------------^
   | grants | |  +---^-------+                               |
   +--+-----+ |      |                                       |
      |       v      |                                       |
   +--v--------------+---------------------------------------+------+
   | vh_trk: 64 trackers, CAM and chains, P0 issue, decision table   |
   +--+----------------+--------------------------+-----------------+
      | P1..P4         |                          | data commands
   +--v----------+  +--v--------+          +------v----+   +----------+
   | vh_sf       |  | vh_llt    |          | vh_lld    |-->| vh_mem   |--> AXI4
   | SF, back-   |  | LLC tags, |          | LLC data, |   | 48 reads |
   | invalidation|  | RRIP      |          | 4 banks   |   | 32 writes|
   +-------------+  +-----------+          +-----------+   +----------+
   vh_excl (exclusive monitors)  vh_ras (logs, counters, scrubber, irq)  vh_regs (APB4)
```

The specification of the ports and registers is `doc/interface.rst`. The design is
described in `doc/architecture.rst`, the review of the plan in `doc/design_review.rst`,
the test plan in `doc/verification.rst`, and synthesis, layout and the gate-level checks in
`doc/implementation.rst`, which holds the detail behind the figures below. Software sees
the registers through `sw/vh_regs.h`.


## Features

| Feature | Checked by |
|---|---|
| Four credited mesh channels, outbound credits counted from the first cycle after reset, REQ decode and a malformed-input filter on every inbound channel, logged per class | `unit_ing`, `malformed_mix`, `rsp_unknown_opcode`, `no_credit_snp_rsp_dat`, `snpresp_bad_state`, `compack_wrong_node`, `reset_credit`, `reset_flit_no_credit`, `make formal` (egress credits across the reset release) |
| Request arbiter with per-class tracker shares and a shared pool, a new request accepted beside owed grants while its share or the pool has room for all of them, up to 32 grants outstanding, a grant ahead of a RetryAck only after losing the response register four cycles in a row, RetryAck and PCrdGrant in retry order, one retry queue across the four QoS classes in which an aged class is granted by the age of its oldest retry, so a waiting retry is passed by at most `QOS_AGING` younger ones, grant reclaim, late grants and prefetch decline | `unit_arb`, `retry40`, `retry_qos0_4`, `retry_mixed_extreme`, `qos_aging_zero`, `mix_qos_regs`, `grant_order_classes`, `qos_order_*`, `prefetch`, `grant_reclaim_egress_held`, `accept_*`, `grant_limit`, `retry_after_burst_io`, `arb_*`, `bw_llc_hit_classes`, `bw_llc_hit_delays`, `atomic_mix_*`, `make formal` (grant order and the acceptance rule with the settings free) |
| 64 trackers with an address CAM, per-line wait chains, pinned ways, an issue order by last pass that keeps a waiting tracker's turn, timeouts that close missing data poisoned and count only while the slice's own message has left, a tracker kept out of allocation until a late SnpResp or owed SnpData comes, and the directory pipeline with its set interlock and replays | `unit_trk`, `unit_p0`, `credit_wait_read`, `credit_wait_comp`, `credit_wait_dbid`, `answer_race_read`, `answer_race_clean_shared`, `answer_race_wrdata`, `answer_race_snoop`, `snoop_credit_hold`, `snoop_credit_hold_abort`, `p0_wait_traffic`, `p0_wait_one_set`, `clean_shared_llc_b_timeout`, `clean_shared_late_owner`, `missing_write_data`, `missing_snoop_data_fwd`, `missing_atomic_operand`, `fill_closed_by_timeout`, `snoop_timeout_owner`, `snp_data_timeout_clean`, `clean_shared_owner_timeout`, `clean_shared_half_data`, `mem_timeout_reuse`, `fwd_data_lost*`, `excl_data_lost*`, `prefetch_data_lost*`, `atomic_data_lost*`, `wbpend_fwd_data_lost`, `snp_late_reuse`, `snp_late_random`, `snp_dup_forged`, `snp_data_after_reuse` |
| Every opcode of the specification, with forwarding, WriteBack-pending and pass-dirty rules | directed tests, `random_sets*` |
| Snoop filter of 1,024 sets x 16 ways with SECDED, pseudo-LRU, and an 8-entry back-invalidation buffer with its own reinstall pass; a job never snoops a core that still owes a SnpResp with its entry and generation, and an owner that still owes data at the timeout gets one more timer run, after which a silent owner stays listed beside its line filled poisoned into the LLC | `unit_sf`, `bi_late_owner`, `bi_late_reader_waits`, `bi_late_clean_answer`, `bi_silent_owner_fill`, `bi_clean_owner_late_sharer`, `fence_bi_owner_lost`, `fence_dirty_owner_inflight`, `answer_race_bi`, `bi_timer_lowered`, `bi_timer_records`, `bi_victim_req`, `bi_lost_response`, `bi_timeout_multi`, `bi_timeout_dirty_owner`, `missing_snoop_data_bi`, `sf_tag_double_error`, `bi_late_resp_reuse`, `bi_storm_min_timeout`, `bi_storm_reset_timeout`, `bi_storm_silent_sharers`, `bi_snoop_credit_wait`, `bi_wbpend_data_run`, `bi_data_run_wbpend` |
| LLC tags with SECDED and RRIP, LLC data in four one-port banks with SECDED per 64-bit chunk and a queue of error write-backs | `unit_llt`, `unit_lld`, `rs_llc_hit`, `lld_ue_scrub_demand` |
| AXI4 master with 48 read slots and a 32-line write queue, read-after-write and write-after-write holds, memory-to-requester streaming, AXI errors to poison, and a restore pass after a B error that puts the failed line back poisoned. A held UC read closed by its timeout takes the line dirty, a CleanShared recalls the owner when its write fails, and the restore waits only for the tracker's own free | `unit_mem`, `axi_rerr`, `axi_berr_victim`, `axi_berr_held_read`, `cmp_timeout_dirty_stream`, `berr_two_restores`, `berr_clean_shared_owner`, `berr_held_read_kinds`, `berr_lines_random`, `clean_shared_recall_evicted`, `clean_shared_silent_recall`, `clean_shared_timeout_berr`, `clean_shared_fenced_berr`, `berr_bi_buffer` |
| Line buffers with byte strobes and poison merging, stray and stale beats dropped, late beats that a timed-out tracker refuses counted as payment of the debt its close records, a bounded wait for memory returns and ALU results, and a completion generator that sends a read served dirty as UD and never resends a streamed beat | `unit_dbuf`, `unit_cmp`, `unit_mem`, `berr_buffer_write_data`, `dbuf_shared_mix`, `io_partial_write_miss_poison`, `extra_beats`, `dat_wrong_node`, `axi_late_detached` |
| Far atomics (add, swap, CAS, signed and unsigned min and max, 32 and 64 bits) with a 20-cycle chain step on one line, in which an atomic hands the line to a following atomic once its final pass has left P3, and 40 exclusive monitors | `unit_amo`, `unit_excl`, `atomic_modified`, `atomic_distinct`, `excl_pair`, `excl_monitor_clears`, `bi_victim_while_excl`, `atomic_poison_chunks`, `atomic_own_line`, `atomic_contention_*`, `atomic_mix_*`, `amo_mix_line`, `amo_mix_set` |
| Snoop engine with fan-out to 32 cores, whose aborted jobs still send their last snoops | `unit_snp`, `ru_31_sharers`, `snoop_abort_credit` |
| Failed-node fence: late SnpResps and late data owed after a timeout keep their tracker or back-invalidation generation from reuse, a per-node fence clock with its own limit register fences a node that still owes, every debt of a fenced node ends, its RSP and DAT flits are dropped and its REQ flits refused (`FENCED`), and its requests already in trackers end with the error completion | `unit_regs`, `unit_ing`, `unit_snp`, the checkers of `vh_fence` and `vh_trk`, `fence_timeouts_64`, `fence_limit_floor`, `fence_limit_lowered`, `fence_late_data_reuse`, `fence_late_data_fenced`, `snp_data_after_reuse`, `fence_silent_storm`, `fence_fwd_owner_lost`, `fence_write_owner_lost`, `fence_error_htid`, `fence_request_chained`, `fence_request_mid_pass`, `owner_debt_clean_answer`, `owner_debt_random`, `late_pay_*` |
| Fenced snoopees and unconfirmed lines: no snoop goes to a fenced core, a fenced owner counts as having promised its data and sent none (`FENCED_OWNER`), and an Upgrade or ExclStore on a line whose SF entry may list a core that lost its copy is served as ReadUnique | `unit_snp`, `unit_sf`, `ucl_upgrade_retried`, `ucl_upgrade_chained`, `ucl_owner_upgrade`, `snp_late_random`, `make model` |
| RAS: per-class counters, first error, 8-entry log, interrupt, and a scrubber for the SF, the LLC tags and the LLC data | `unit_regs`, `unit_ras`, `unit_dbuf`, `registers`, `scrub_errors`, `lld_clean_ue_once`, `write_queue_ecc`, `line_buffer_ue`, `lat_llc_hit_ecc` |
| APB4 registers and performance counters | `unit_regs`, `unit_ras`, `registers`, `perf_counters`, `ras_controls`, `ras_same_cycle`, `reset_regs_mid` |

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Unloaded LLC-hit read, REQ flit in to first DAT flit out | 13 cycles with no other op in the slice, also with a correctable error in the tag and in the data, on commit 4bc6d3f. With the scrubber at its fastest interval, 13 cycles for eight reads placed without regard to the scrub walk (`lat_llc_hit_scrub`). A read that meets a scrub pass of its own set in P1 to P4 waits for the set interlock, and no test measures that case | at most 14 cycles with no other op in the slice (a scrub pass counts as one); a read that meets a scrub pass of its own set waits up to 4 cycles more for the set interlock | `make test` (`lat_llc_hit`, `lat_llc_hit_scrub`, `lat_llc_hit_ecc`) |
| LLC-hit read sent 0 to 8 cycles after a read whose corrected beat waits for its write-back, which holds every demand read | 14 cycles on commit 4bc6d3f. The write-back adds one cycle at offsets 4 and 5, and without it the pairs take 13 cycles, or 14 at offsets 0 and 1 | none, a measurement | `make test` (`lat_llc_hit_wb_pending`) |
| Line buffers, longest run of refused cycles of the shared memory and ALU write slot under the worst mix | 5 cycles, 6 with the fills bound to one half and the LLC hold used, on commit 4bc6d3f. On commit 0960fa8 the slot took its turn 4 times in the 3,000 cycles of `dbuf_shared_mix` and never needed the hold, counts that the test does not print | at most 11 (specification) | `make test` (`unit_dbuf`, `dbuf_shared_mix`) |
| 32 cores, LLC-hit reads at uniform random addresses | 0.500 lines per cycle, 0.471 with the scrubber at its fastest interval. With three reads per core in flight, each in a random QoS class and each line dropped once read, 0.500, and 0.490 with the scrubber. The same with cores that resend 0 to 20 cycles after PCrdGrant and send CompAck 0 to 4 cycles after data, and a mesh that delivers every slice flit 0 to 3 cycles late: 0.495 (both seeds), 0.489 with the scrubber, with about 9,800 RetryAcks and as many PCrdGrants in the 20,000 cycles | at least 0.45 | `make test` (`bw_llc_hit`, `bw_llc_hit_scrub`, `bw_llc_hit_classes`, `bw_llc_hit_classes_scrub`, `bw_llc_hit_delays`, `bw_llc_hit_delays_scrub`) |
| 32 cores doing atomics on one line, worst request from its first REQ flit (retries included) to its CompData | 650 / 1,279 / 2,559 cycles with 1 / 2 / 4 outstanding per core and every core in class 0, at a chain step of 20 cycles. With four outstanding at the reset registers: 2,559 with core c in class c mod 4 (both seeds), 2,546 to 2,567 with a class drawn per request (seeds 1 to 4), 2,542 to 2,549 with two classes, 2,776 and 2,780 with one core in a class of its own, 2,541 with every `QOS_SHARE` 0 or at its largest. Outside the target, with `QOS_AGING` 255: 6,246, and 13,373 with `QOS_SHARE` giving class 3 the pool | at most 3,000 with up to four outstanding per core in any QoS classes, with `QOS_SHARE` and `QOS_AGING` at their reset values (specification) | `make test` (`atomic_contention_1`, `_2`, `_4`, `atomic_contention_classes`, `atomic_mix_*`) |
| Pass wait in P0 with many trackers on one set | 154 cycles with 32 of the 64 trackers on one set (`unit_p0`), and 338 cycles in `p0_wait_traffic` (seed 1, printed by the `a_p0_wait` checker), on commit 4bc6d3f. On commit 7f1f3f3 the same run gave 308 cycles, the longest of any top-level run of `.ci/run`. With reads of 24 lines of one SF set, at most 204 cycles from a tracker's last answer to its next message (`p0_wait_one_set`, seed 2, 194 with seed 1, on commit 4bc6d3f) | at most 734 in P0, and 1,298 from answer to message (specification) | `make test` (`unit_p0`, `p0_wait_traffic`, `p0_wait_one_set`) |
| 8 I/O agents with 16 WriteNoSnpFull or WriteNoSnpPtl each in flight, in random classes, half to LLC-resident lines and half to new lines | 0.318 writes per cycle at the reset registers and 0.317 with `QOS_AGING` 16 (+0.2%, seed 1); seeds 2 and 3 give +1.5% and -0.15% | none in the requirements; the test fails when the reset registers give more than 2% less than `QOS_AGING` 16 | `make test` (`io_write_qos_aging`, without the reference monitor) |
| Two agents injecting one malformed message per 100 | every injection logged in its class, reclaimed grants as the reference monitor predicts, all 64 trackers free at drain, on commit 4bc6d3f | as stated | `make test` (`malformed_mix`) |
| Completion of every accepted request | within the bound of the specification in every top-level run of `make test` in `.ci/run` of commit 7f1f3f3 (386 runs report the figure), with the fence term only while a node may owe; least margin 6,548 cycles, 8 against a bound of 6,556 (`snp_data_timeout_clean`); longest completion 31,238 cycles against 565,075, with a node owing (`bi_storm_reset_timeout`) | within the bound | `make test` (reference monitor) |
| Line and branch coverage, unit and top-level tests merged | 99.6% of lines (4,959 of 4,977), 99.4% of branches (2,050 of 2,062), 88 of 88 cover points of the test plan, 4 exclusions, on commit f524088 (`.ci/run`) | 90%, every cover point | `make coverage` |
| Formal proofs | 99 proofs passed on commit f524088, none bounded, the grant order and the acceptance rule of `vh_arb` (with `QOS_SHARE` and `QOS_AGING` free to change), the line buffer read address and the tracker CAM among them by k-induction | all proved | `make formal` |
| Mutants | 30 of 30 killed, none waived, on commit f524088 | 30 of 30, at most two waived | `make mutants` |
| Checker faults | F1 to F10 (`dv/mutants/checkers.tsv`, written by hand) each stopped by the check its row names, on commit f524088. F9 drops the class condition from an acceptance and F10 breaks the owed total of `vh_arb`, each stopped in `unit_arb` by `a_arb_accept_rule` and `a_arb_owed_model`. F8 gives a tracker allocated while an op is in P2 the stale P3 interlock hit of its old line and is stopped in `unit_p0` by `a_p0_busy`. F2 runs against `bi_storm_silent_sharers`. F6 and F7 stall every directory pass for 40,000 cycles in `mix_short_timeouts`. F6 runs with the reference monitor and is stopped by its completion bound, and F7 runs without the monitor and is stopped by `a_entry_frees`. Neither reaches `a_p0_wait`, because a replayed pass goes back into the pool behind the passes that issued while it waited | every named assertion fires, and a stalled request fails its bound | `make mutants` |
| Seed sweep of the random tests | the whole sweep (610 runs) on commit 72369eb: 610 passed, none failed, `fence_silent_storm` included on seeds 1 to 20 | every run passes | `make sweep` |
| Protocol models | message model 4,839,406 states in 130 s, pipeline model 1,923,988 states in 35 s, QoS model 944,375 states in 21 s, no error, on commit 33801e6, whose models are this tree's, beside test runs | no error, five minutes on 2 cores | `make model JOBS=2` |
| Full-size slice, worst setup slack before placement | +227.9 ps, no failing endpoint of 149,998, on commit 322262c, whose RTL is this tree's; 791,122 cells (76,080 flops) and 517 macros, 639,911 um2 of which 542,334 in macros, 47 minutes and 3.5 GB beside a layout and test runs. The worst paths run in `vh_sf` from the P5 set register to the write address of the state macros | 0 ps or more | `make synth` |
| Unit synthesis of the units this tree changes, worst setup slack before placement | `vh_arb` +325.2 ps (62,722 cells, worst path from the overflow flags of the owed store through the grant class to the class counts), `vh_trk_pend` +116.6, `vh_dbuf_arm` +294.5, `vh_trk_cam` +676.0, `vh_dbuf_read` +704.3, `vh_trk_progress` +819.1, `vh_snp_rsp` +931.8, `vh_amo` +1,083.2, each at full size on this tree's RTL of the unit; `vh_dir_stage` +160.2, `vh_sf_bi` +460.0 and `vh_trk_p0` +658.2 at `SET_W=6` on this tree's RTL of the unit | 0 ps or more | `make synth UNIT=<unit>` |
| Unit layouts at `SET_W=6` | 39 of 41 units and submodules passed on this tree's RTL of the unit. `vh_dbuf_read` failed three attempts in detailed placement beside its RAM macros, and `vh_dbuf_place` failed setup by 30 ps at WC on this tree's RTL and by 13 ps on earlier RTL; see the table below and known issues | every unit passes | `make pnr UNIT=<unit>`, table below |
| Gate-level netlist at `SET_W=6` | on the netlist of commit 488fc50, every control output known from the third cycle of reset in Icarus, and `lat_llc_hit` passed on the flattened netlist from random flop state at 13 cycles; 1 hour 56 minutes, 10.9 GB. The RTL has changed since (see known issues) | control outputs known after reset, one top-level test passes | `make gate` |
| `.ci/run` wall time | On commit f524088 in a fresh clone with an empty HOME on 2 CPUs (`taskset -c 0,1`), with the other cores idle but for short runs: lint 181 s, elab 148 s and formal 331 s (99 passed) beside the test step, test 2,516 s (513 passed, 0 failed, 3 known), coverage 11 s, mutants 1,398 s (40 of 40 killed: 30 mutants and the checker faults F1 to F10), 3,918 s (65 minutes) in all, over the half-hour aim | about half an hour, at most 120 minutes | `.ci/run` |

## Layout

Each unit is laid out on its own at `SET_W=6` with the configuration and constraints of
`make synth` (`make pnr UNIT=<unit>`). The six units above about 40,000 cells are laid out
submodule by submodule, and the assembly of the laid-out parts is not built. A row gives
the last run of its unit, on the commit named. Slack is the worst after routing with
extracted parasitics, hold including removal on the reset pins. The run time counts the
flow's steps, synthesis included, on a machine shared with other layouts and builds.
`python3 syn/table.py --layout` prints these figures from the run folders, and
`doc/implementation.rst` lists every submodule of the plan.

| Unit or submodule | Cells | Core area (um2) | Setup WC / BC (ps) | Hold WC / BC (ps) | Router DRC | Run time (min) | State |
|---|---|---|---|---|---|---|---|
| `vh_egr` | 2,768 | 687 | +1,366 / +1,649 | +32.8 / +24.7 | 0 | 30 | passed, commit f29d2b6; `rst_n` to the egress credit counters +1,816 ps recovery (WC) and +27.0 ps removal (BC) |
| `vh_regs` | 5,073 | 1,392 | +863 / +1,166 | +36.4 / +28.6 | 0 | 10 | passed, commit 28e9134, whose RTL of the unit is this tree's |
| `vh_ing` | 8,406 | 2,579 | +369 / +1,212 | +45.3 / +27.7 | 0 | 18 | passed, commit 72369eb, whose RTL of the unit is this tree's |
| `vh_amo` | 10,961 | 4,283 | +566 / +1,275 | +28.4 / +18.7 | 0 | 15 | passed, commit 28e9134, whose RTL of the unit is this tree's |
| `vh_excl` | 12,208 | 4,036 | +946 / +1,111 | +27.0 / +18.0 | 0 | 141 | passed, commit 22423c7 |
| `vh_fence` | 5,527 | 1,584 | +1,421 / +1,660 | +36.5 / +25.8 | 0 | 12 | passed, commit f484a48 |
| `vh_ras` | 21,436 | 6,068 | +627 / +1,268 | +39.8 / +27.2 | 0 | 24 | passed, commit 57ebca7 |
| `vh_llt` | 31,100 | 16,330 | +343 / +913 | +16.8 / +26.5 | 0 | 88 | passed, commit 57ebca7, 12.6 GB at its peak |
| `vh_cmp` | 26,587 | 9,670 | +386 / +995 | +42.3 / +28.1 | 0 | 38 | passed, commit 0195017, whose RTL of the unit is this tree's, 10.7 GB at its peak |
| `vh_arb` | 64,300 | 19,066 | +42 / +751 | +39.0 / +27.0 | 0 | 87 | passed, commit 322262c, whose RTL of the unit is this tree's, 19.6 GB at its peak in detailed routing |
| `vh_trk_address` | 31,216 | 9,558 | +288 / +777 | +55.6 / +35.6 | 0 | 38 | passed, commit 06615b9, whose RTL of the unit is this tree's, 9.8 GB at its peak |
| `vh_trk_request` | 10,442 | 3,130 | +387 / +804 | +63.6 / +40.5 | 0 | 41 | passed, commit 52379fd |
| `vh_trk_result` | 21,132 | 6,614 | +350 / +789 | +41.9 / +33.8 | 0 | 27 | passed, commit cda910c |
| `vh_trk_pin` | 12,919 | 4,681 | +1,022 / +1,459 | +47.2 / +30.7 | 0 | 30 | passed, commit f484a48, at 30% utilization for its 2,506 pins |
| `vh_trk_cam` | 14,038 | 4,722 | +248 / +762 | +50.9 / +31.5 | 0 | 20 | passed, commit 28e9134, whose RTL of the unit is this tree's, at 30% utilization for its pins |
| `vh_trk_p0` | 33,699 | 11,519 | +198 / +729 | +46.6 / +28.1 | 0 | 34 | passed, commit 78c0f33, 12.6 GB at its peak, with timing repair aiming for a 50 ps setup margin. Two runs on the earlier RTL failed setup at WC, by 31 ps and, with that margin, by 7 ps, on the path from the tracker set inputs through the set compare to `issue_idx`, which this tree takes out of the cycle by registering the interlock |
| `vh_trk_hold` | 1,644 | 448 | +419 / +1,196 | +42.4 / +30.5 | 0 | 7 | passed, commit 72369eb, whose RTL of the unit is this tree's |
| `vh_trk_restore` | 359 | 85 | +1,532 / +1,730 | +32.0 / +26.0 | 0 | 4 | passed, commit 3c5ca73 |
| `vh_trk_progress` | 37,095 | 8,890 | +335 / +805 | +54.3 / +33.1 | 0 | 52 | passed, commit 28e9134, whose RTL of the unit is this tree's, 13.7 GB at its peak |
| `vh_trk_pend` | 38,930 | 9,453 | +44 / +673 | +33.6 / +30.0 | 0 | 43 | passed, commit 678e219, whose RTL of the unit is this tree's, 13.1 GB at its peak, with 8 threads |
| `vh_dir_stage` | 5,469 | 1,313 | +40 / +687 | +24.5 / +22.9 | 0 | 8 | passed, commit 5544239 |
| `vh_sf_pipe` | 27,742 | 7,814 | +70 / +724 | +28.6 / +24.1 | 0 | 32 | passed, commit 678e219, whose RTL of the unit is this tree's; the run before, on commit 06615b9, failed setup by 197 ps at WC on paths from the input `pipe_look_free_clean`, which now only selects between two allocation ways picked ahead of it |
| `vh_sf_bi` | 27,674 | 7,910 | +14 / +664 | +35.0 / +25.1 | 0 | 16 | passed, commit 78c0f33 (with `vh_sf_bi_slot` and `vh_sf_bi_send`), 9.7 GB at its peak |
| `vh_dbuf_read` |  |  |  |  |  |  | failed three times on this tree's RTL, no figure. At 40% utilization (commit 28e9134) detailed placement found no place for 26 cells beside the RAM macros in global routing (DPL-0036). At 25% (commit 72369eb) hold repair in clock tree synthesis stopped at the resizer's buffer cap after 4,220 buffers for 1,370 endpoints, the macro data pins fed straight from the unit's ports. Without the cap (commit 019020f) it placed 5,763 hold buffers and detailed placement then found no place for 77 of them |
| `vh_dbuf_arm` | 36,234 | 11,455 | +18 / +625 | +71.8 / +32.6 | 0 | 51 | passed, commit 678e219, whose RTL of the unit is this tree's, 12.4 GB at its peak |
| `vh_dbuf_place` | 26,808 | 6,618 | -30 / +612 | +29.7 / +26.2 | 0 | 22 | failed setup at WC, commit 7f1f3f3 (this tree's RTL of the unit), second attempt, on a path through the unit from the input `iq_addr` through the inbound head's beat-state lookup and the trial select to the write-port output `wr_code`, which the unit constraints give both an input and an output budget. The first attempt, on commit 678e219, before this tree placed the write for each owner of the shared slot and each need of the inbound head ahead of both, failed by 13 ps (26,061 cells) on a path from `amo_dbuf_wr_valid` to `wr_code`. `make synth UNIT=vh_dbuf_place SET_W=6` gives +280 ps on this tree's RTL and +118 on the earlier |
| `vh_dbuf_owe` | 27,278 | 7,710 | +836 / +1,362 | +56.8 / +36.8 | 0 | 42 | passed, commit 72369eb, whose RTL of the unit is this tree's, 9.0 GB at its peak; the steps up to global routing are those of the run on commit 28e9134, whose RTL and settings of the unit are the same, which was stopped in detailed routing |
| `vh_mem_wq` | 44,106 | 16,483 | +16 / +677 | +35.1 / +11.0 | 0 | 107 | passed, commit 0195017, whose RTL of the unit is this tree's, 16.4 GB at its peak |
| `vh_mem_rtn` | 5,001 | 1,556 | +897 / +1,141 | +35.7 / +24.7 | 0 | 28 | passed, commit f29d2b6 |
| `vh_mem_ev` | 1,660 | 1,689 | +1,504 / +1,648 | +33.5 / +18.5 | 0 | 14 | passed, commit 0164f6d |
| `vh_mem_rows` | 2,293 | 1,920 | +386 / +1,187 | +53.4 / +16.7 | 0 | 31 | passed, commit 8fa38a5, at 25% utilization after the first run at 40% stopped in macro placement |
| `vh_mem_serve` | 468 | 82 | +594 / +934 | +35.0 / +26.9 | 0 | 6 | passed, commit 72369eb, whose RTL of the unit is this tree's |
| `vh_mem_slots` | 5,004 | 1,920 | +494 / +888 | +49.0 / +31.6 | 0 | 53 | passed, commit b22a051 |
| `vh_mem_axi_addr` | 71 | 17 | +1,159 / +1,209 | +22.1 / +19.7 | 0 | 87 | passed, commit b4afb9d |
| `vh_lld_rtn` | 14,636 | 4,905 | +614 / +1,300 | +48.5 / +30.4 | 0 | 61 | passed, commit 64665cf |
| `vh_lld_fill` | 3,075 | 901 | +719 / +1,008 | +44.2 / +30.0 | 0 | 24 | passed, commit 8fa38a5 |
| `vh_lld_scrub` | 811 | 201 | +1,225 / +1,578 | +31.2 / +24.5 | 0 | 4 | passed, commit 72369eb, whose RTL of the unit is this tree's |
| `vh_snp_jobs` | 43,984 | 11,693 | +458 / +868 | +58.2 / +40.8 | 0 | 86 | passed, commit 06615b9, whose RTL of the unit is this tree's, 14.2 GB at its peak |
| `vh_snp_rsp` | 2,124 | 529 | +678 / +1,003 | +37.4 / +24.7 | 0 | 7 | passed, commit 06615b9, whose RTL of the unit is this tree's |
| `vh_snp_send` | 2,133 | 1,738 | +277 / +805 | +40.0 / +17.8 | 0 | 8 | passed, commit 72369eb, whose RTL of the unit is this tree's |
| `vh_snp_report` | 2,361 | 533 | +42 / +691 | +39.6 / +22.5 | 0 | 7 | passed, commit f29d2b6 |

## Build and test

The tools are Verilator 5, slang, Yosys with read_slang, SymbiYosys with bitwuzla, Verible
and rumur, and the OpenROAD flow with ASAP7 for `make synth`, `make pnr` and `make gate`.

| Command | What it does |
|---|---|
| `make test` | builds and runs every unit test and every top-level test from random initial state, and prints `N passed, N failed`; tests in `dv/tests/known_issues.txt` are reported but do not fail the run |
| `make lint` | Verilator `-Wall` and slang at full size and at `SET_W=6`, with and without the checkers, and the Verible format check of every `.v`, `.sv`, `.svh` and `.vh` file; the five passes run side by side |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make formal` | every SymbiYosys proof in `dv/formal`; fails on anything but a proof |
| `make coverage` | merges the coverage files of `make test`, fails under 90% or on an unhit cover point of the test plan; a known failing run that stopped on an assertion leaves no file and is named and left out |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv` and `dv/mutants/checkers.tsv`, each applied to a copy and built with the flags and object cache of `make test`; a run that ends without a verdict in its log fails the step with its reason |
| `make sweep` | the random tests over the seeds of `dv/tests/sweep.txt` (outside CI) |
| `make model` | the three protocol models under rumur (outside CI; rumur is the distribution's package) |
| `make synth` | ASAP7 synthesis of the full slice and its timing report (outside CI); `UNIT=vh_snp` for one unit |
| `make pnr` | layout unit by unit at `SET_W=6` (outside CI); `UNIT=vh_excl` for one unit |
| `make gate` | the slice's netlist at `SET_W=6` from unknown state through reset in Icarus, then one top-level test on it in Verilator (outside CI) |
| `.ci/run` | installs what it needs, then lint, elab, formal, test, coverage and mutants |

After `make test`, one top-level test runs as `build/test/tb_top/Vtb_top +test=<name>
+seed=<n>`, and `+trace` prints every flit. `make test` and `make mutants` use as many jobs
as `nproc` reports (`JOBS=4` overrides it).

`make test` starts the longest builds and runs first, so that the pool does not end on one
long run. The order comes from `dv/tests/run_seconds.txt`, which holds the wall seconds of
every build and run of a 2-job `make test`. A test missing from it starts first. Every run of
`make test` writes the same figures to `build/test/times.txt`, and the file is refreshed
from there when the list or the long tests change.

Most multi-seed rows of `dv/tests/list.txt` keep every seed in CI. Fifteen seeds of the
traffic tests were folded into `make sweep`, because on commit 0195017 the 380 runs of a
full `make test` hit 6,819 of the 6,853 line, branch and cover points (`make coverage`) and
without them the same 6,819. These are the third and fourth seeds of every `random_sets*`
row (seeds 6 and 10 of `random_sets16`, because seed 14 alone hits the `BI_TIMEOUT` 0 branch
of `vh_sf_bi`), the second seed of `p0_wait_traffic`, `malformed_mix_qos0`,
`timeout_regs_traffic`, `mix_qos_regs`, `mix_axi_extreme` and `fence_silent_storm`, and the
third of `snp_late_random`. The sweep runs each of these tests on 20 or 50 seeds.

## Release status

This is not release 1.0. Between the design and the release stand passing layouts of
`vh_dbuf_read` and `vh_dbuf_place`, the assembly of the laid-out parts of the six large
units, and a `make gate` run on the netlist of this tree's RTL.

## Known issues

Each line names a failing test, a missed target, a feature not yet built or a weakness
found by review, with its reason.

- Of the 41 units and submodules of the layout table, 39 have passed `make pnr` on this
  tree's RTL of the unit (the table names the commit of each run; a row on an earlier
  commit is one whose RTL has not changed since). `vh_dbuf_read` failed three attempts on
  this tree's RTL: detailed placement found no place for cells beside its RAM macros, first
  at 40% utilization, then at 25% for the 5,763 hold buffers that its macro data pins need,
  because they take their data straight from the unit's ports against a 50 ps macro hold
  time. `vh_dbuf_place` missed setup at WC in both its attempts, the layout
  target of every unit passing: by 13 ps on earlier RTL, from the ALU write's valid input
  through the choice of the shared write candidate to the write-port output, and by 30 ps
  on this tree's RTL, which selects between placements computed ahead of that input, from
  the inbound head's address through its beat-state lookup to the same output. Both are
  paths from a unit input to a unit output, which the unit constraints give a quarter clock
  each, while in the slice the write port goes straight to the RAM macro pins of
  `vh_dbuf_read`. In the full-size netlist of `make synth` on commit 4e2d5a6, the worst
  path through that write port has +878 ps before placement (an OpenSTA query run by hand,
  not a make target), but no layout of the slice shows what wires add. The logic that the six large units (`vh_trk`, `vh_sf`, `vh_dbuf`,
  `vh_mem`, `vh_snp`, `vh_lld`) keep outside their laid-out submodules, and the assembly of
  those submodules, are not laid out.
- `vh_ffs` finds the lowest set bit through a ripple, which the laid-out units were signed
  off with. A log-depth form lifted the unit synthesis slack of an earlier `vh_arb` from
  +75.5 ps to +266.6 ps, but it would change eight laid-out units, so it waits for their
  next layout.
- `make gate` passed on the netlist of commit 488fc50, whose RTL predates the failed-node
  fence and many later fixes. It has not been run on this tree's netlist, because the
  layouts hold the memory it needs. The model of the
  flattened netlist follows the reset level from time zero (`async2sync`), and the RTL reset
  checks start at the second clock edge of the power-up reset, because an edge-triggered
  simulation model never sees a reset that is already asserted at time zero.
- A SnpResp or data beat holds its tracker's timeout for 8 cycles, which covers the report
  delay of an idle snoop engine and line buffer. When many job reports or buffered beats
  are queued, a report can come later than that, and an answer can then still be taken
  while its timeout is logged. Once the timeout is due, a flit renews the hold only once, so
  a real answer that comes after a stray with the tracker's htid may find no hold. No test
  reaches either case. While a job still has snoops to send, none of the tracker's waits
  count, its WrData and memory waits included. The ports show neither the start of a job
  nor its queued snoops, so the reference monitor holds a tracker timeout that is due open
  until 76 cycles of SNP credit or an idle SNP port show that no snoop of the job is left.
- Three tests hold atomic contention with `QOS_AGING` at 255 to the 3,000 cycles that the
  target sets at the reset registers, and fail: 6,246 cycles, and 13,373 with `QOS_SHARE`
  giving class 3 the pool (`atomic_mix_share0_aging255`, `atomic_mix_share127_aging255`,
  `atomic_mix_high_share_aging255`). These settings are outside the target. A queued retry
  can then be passed by 255 younger retries before its class ages. While every tracker is held, each of those grants waits for
  a tracker to free, which on this load is one atomic every 20 cycles, so the register's own
  rule lets that wait reach 5,100 cycles. The target holds at the reset registers in every class mix that
  `make test` runs, with 220 cycles to spare at worst. The early hand-over lets a
  successor's snoops reach cores before the CompData of the atomic ahead has left. They go
  only to cores that kept the line or never answered. The reference monitor accepts such a
  snoop from any atomic behind a started atomic, because the ports do not show when the pass
  ahead left P3. `amo_mix_set` checks every atomic's old value, every read and writeback
  against the line's order of acceptance, and saw 7 and 10 such snoops on its two seeds.
- Near the end of a back-invalidation job or of its data run, an owner's SnpResp can fall on
  the other side of the end from its beats and be logged `RSP_STRAY` alone, while its data
  is still taken. The specification does not say whether that is allowed, and the
  `late_pay_bi*` sweeps accept at most one such stray. The reference monitor's
  `WB_UNLISTED` check assumes that a writeback arriving after a back-invalidation's first
  snoop waits for that job and that the per-core wbpend count never saturates.
- A silent back-invalidation owner stays listed in its state beside its line filled into
  the LLC dirty and poisoned, so the LLC copy and the owner's own dirty copy, if it still has
  one, are both dirty until the owner answers a snoop, writes the line back or forwards it
  dirty. A sharer's SnpResp in the data run is logged `RSP_STRAY`, as the specification
  has every late answer but the owner's, and still takes the core out of the SF. The
  reference monitor takes an answer in the run and accepts either outcome for one within 4
  cycles of the run's close, a window the specification does not give. `vh_llt` computes the
  reinstall's LLC dirty compare (`llt_p4_re_dirty`), which
  nothing uses.
- `.ci/run` took 65 minutes on 2 CPUs on commit f524088, against an aim of half an hour
  (the limit of 120 minutes holds). The test step alone took 2,516 s and the mutants 1,398 s.
- A B whose ID names no outstanding write is dropped with no log record and no count, so
  the rule that every unexpected input is logged is not met for it (an R beat with an
  unknown ID is logged `AXI_LATE`). BREADY is low while no write is outstanding, so such a B
  waits on the bus and is taken as the B of the next write given its ID. The mend is in
  `vh_mem_wq`, whose layout takes about two hours, and was not made.
- When `SF_UE_TAG` and `SF_UE_STATE` arise in one cycle, the state error is counted but not
  logged, and `vh_dbuf_merge` does not count a `BUF_UE` in a half whose beat is already
  marked poisoned. The specification gives neither case.
- `ERR_CNT` saturation has no test. Ten sources can raise a class at most ten times a
  cycle, so it takes 429,496,730 cycles, about 18 minutes of the `unit_ras` testbench with
  coverage. `PERF` wrapping, a counter cleared in the cycle of its event, an event in the
  cycle of a log clear, the order of line buffer events within one cycle and the limit of
  eight waiting events are tested at the ports of `vh_regs` with `vh_ras` (`unit_ras`) and
  of `vh_dbuf` (`unit_dbuf`), not at the slice ports, where they need 2^26 cycles of 64
  busy trackers or happen in cycles the ports do not show. The order check of `unit_dbuf`
  runs only where no stale beat is dropped, because such a drop is offered to the log a
  cycle before it is counted. The line buffer operand-store error of an ALU read is not
  reached, because no input of the slice or of `vh_dbuf` can corrupt a stored operand
  word, and no test flips one of its bits.
- The reference monitor reclaims every outstanding grant by the `GRANT_RECLAIM` setting in
  force at the time, while the specification counts each grant from the setting in force
  when its PCrdGrant left. The arbiter corner tests therefore send all their grants at one
  setting, and no test changes the setting while grants are outstanding.
- The specification does not say what an atomic returns when the snoopee's promised dirty
  data timed out and the atomic's own chunk lies in the half that did arrive. The slice
  returns a poisoned zero beat and writes nothing, as for a missing chunk, and no test in
  `make test` checks that case. Whether an ExclLoad closed by that timeout still sets its
  exclusive monitor is not tested either.
- The P0 wait of the completion bound (734 cycles per pass) counts one request per tracker,
  one pass per back-invalidation entry and no B-error restore pass. A tracker that frees
  during the wait and comes back through the successor or atomic port with a new request, a
  reinstall pass repeated because its set is pinned, and a restore pass can each lengthen
  the wait by 5 cycles, and no figure bounds how many of them come. The checker assertion
  `a_p0_wait` still holds every pass to 734 cycles, so a legal run with many such passes
  could fire it. The longest P0 wait in the measured results is less than half of 734
  cycles.
- The tracker lifetime assertion (`a_entry_frees`) needs the slice top, so it does not
  run in `unit_trk`. The reference monitor adds the fence term to every open request while
  any node may owe, with the largest limit such a clock may have taken, which is loose.
- The tracker testbench (`unit_trk`) fences no node but the I/O requester of its CleanShared
  cases. A forged SnpResp with the owed HTID from the owing core cannot be told from the
  late answer and ends its SnpResp debt, and with dhome clear its data debt too. A core that
  keeps answering late, but never owes for a whole fence limit, is never fenced, and the
  back-invalidation storm it can keep up on a full set has no bound.
- The `FENCED_OWNER` record takes its line address from the tracker or back-invalidation
  entry through a combinational path out of the snoop engine and back, and when a stray
  SnpResp is logged in the same cycle only the stray gets a record.
- The fence's debtor vector ORs a decoded node number from each of the 160 debt records (two
  per tracker and one per back-invalidation entry and generation). With the debt records it
  costs about 83,000 cells of the full-size slice (`make synth`, 745,514 cells on commit
  cda910c against 662,234 on commit cca7ca3, just before the fence).
- A B-error restore that waits for the back-invalidation buffer holds every other restore
  pass, because the tracker can hold the requests of only one line. When the write of a
  CleanShared's owner data fails or its wait times out, the owner is recalled and loses its
  copy even when the write succeeds later.
- The line buffers queue up to eight events for the log behind the one on offer, so a long
  enough burst of strays, stale beats and late memory beats is counted in full but logged
  only in part, as the specification allows. While an LLC data write-back waits, every
  demand read is held (`lat_llc_hit_wb_pending` in the measured results). For a second
  line of the same set, and so of the same bank, `lat_llc_hit_behind_writeback` measures 18
  cycles at most on commit 4bc6d3f, one more than the same pair without the error.
- A memory return or ALU result that has waited 4 cycles for a line buffer write port goes
  ahead of the inbound beat of that cycle, which waits in the 8-entry inbound queue. The
  queue is asserted never to fill (`a_ing_queue_room`), but that it cannot is not shown
  when inbound beats arrive in every cycle for long while LLC returns and waiting writes
  also want both halves. The wait bound of the shared write slot holds whatever the inbound
  traffic.
- Any write of `QOS_SHARE` or `QOS_AGING` restarts every aging count, so across one write a
  class can wait for the grants sent before it plus `QOS_AGING` + 3. With the shares adding
  up to 63 or more every share-0 class is served through one pool tracker (as specified,
  but slow: `retry_mixed_extreme` measures 34,299 cycles for the worst such read).
- The reference monitor checks the grant order between QoS classes only against classes
  whose room the ports show (every share 0, or a share of 64 or more). The `qos_order_*` tests
  check the order, the aging bound and whether a new request is accepted beside owed grants
  at the reset registers and four other settings, because every tracker there is held by
  the test's own reads. The ports do not show when a back-invalidation job starts, so a job whose snoop waits long for SNP credit
  leaves the monitor unsure whether it timed out, and `bi_snoop_credit_wait` expects its
  timeout from the time of the miss.
- M26, F2, F3, F6 and F7 each need a build of the top-level testbench in `make mutants`,
  and F1 stops `unit_sf` in the cycle in which the testbench's own job check also reports
  the fault. The force of F6 changes the precompiled header, so F6 compiles every group of
  the testbench again and is the longest row. `unit_trk` also kills M26, but only at its
  watchdog after 20,000,000 cycles (280 s against 144 s for the top-level build and run),
  so the row keeps `lld_clean_ue_once`.
- The slice is far larger than its arrays need. The largest parts are the tracker entries
  (the three field stores come to 53,752 cells at `SET_W=6` on commit fe01b9a), the SF,
  `vh_snp` and `vh_mem`.
- `vh_trk` has 899 lines, nearly all ports and instance connections (about 40 lines of its
  own logic). `duplicates` finds little else than such pass-through port groups between
  `vh_home`, `vh_trk`, `vh_dir_stage` and `vh_trk_seq`, and the three bank instances of
  `vh_snp`, whose checker reaches into the banks by instance name.
- The message model is cut to fit five minutes on 2 threads. It loses snoops of one
  back-invalidation per run and fails one victim write per run, each only while no other
  request is in flight, and then sends one request at a time. It issues a writeback, evict
  or exclusive request only while nothing else is in flight, and evicts from the SF or LLC
  only beside at most one request. It has no back-invalidation generations. A tracker snoop
  is answered after its timeout at most once per run, only by a core with an Upgrade or
  ExclStore outstanding, and never in a run that loses a back-invalidation snoop. Each run
  has at most one timeout event, no node is fenced, and a lost snoop records no debt. Only
  the WrData of a writeback times out, once it is on its way or its writer holds no copy.
  The QoS model has four requesters, two trackers, one outstanding grant and three queue
  entries, with fixed settings, and does not check the overflow turns between classes or
  the round robin by node.
