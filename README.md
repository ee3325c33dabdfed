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
| Four credited mesh channels, REQ decode and the malformed-input filter on every inbound channel with per-class logging | `unit_ing`, `malformed_mix`, `rsp_unknown_opcode`, `no_credit_snp_rsp_dat`, `snpresp_bad_state`, `compack_wrong_node` |
| Request arbiter: per-class tracker shares with a pool of at least one tracker, RetryAck and PCrdGrant in retry order with a per-requester overflow count that never stalls the REQ path, aging across four QoS classes with register floors that keep every class served, grants used in the order they left, grant reclaim, late grants, prefetch decline | `unit_arb`, `retry40`, `retry_qos0_4`, `retry_mixed_extreme`, `qos_aging_zero`, `qos_aging_zero_load`, `prefetch`, `grant_reclaim_egress_held`, `malformed_mix` (reclaim count), `make formal` (grant order) |
| 64 trackers with an address CAM, per-line wait chains that keep completion order per line, pinned ways, timeouts that close missing data poisoned (a silent owner's data counted as lost, and a CleanShared left with the owner's data unwritten answered DERR), a tracker whose snoop went unanswered kept out of allocation until the late SnpResp comes, and the directory pipeline with its set interlock and replays | `unit_trk`, `atomic_then_mixed`, `malformed_mix_qos0`, `missing_write_data`, `missing_snoop_data_fwd`, `missing_atomic_operand`, `fill_full_set`, `fill_closed_by_timeout`, `snp_data_timeout_owner`, `snoop_timeout_owner`, `snoop_timeout_sharer`, `snp_data_timeout_clean`, `clean_shared_owner_timeout`, `mem_timeout_reuse` |
| Every opcode of the specification, with forwarding, WriteBack-pending and pass-dirty rules | directed tests, `random_sets*` |
| Snoop filter, 1,024 sets x 16 ways, SECDED with the tag word kept twice, pseudo-LRU preferring few sharers, 8-entry back-invalidation buffer with a timeout of at least three ticks and its own reinstall pass, which names as owner only a silent owner of the evicted line, lists the silent cores as sharers when dirty data came home or the LLC holds the line dirty, and takes home SnpData whose SnpResp never counted, logging `UNCONTAINED` for the chunks it poisons. A job never snoops a core that still owes a SnpResp with its entry and generation | `unit_sf`, `unit_regs`, `bi_half_data_uncounted_resp`, `bi_victim_req`, `bi_lost_response`, `bi_timeout_multi`, `bi_timeout_dirty_home`, `bi_timeout_dirty_owner`, `bi_dropped_resp_data`, `missing_snoop_data_bi`, `sf_tag_double_error`, `sf_tag_copy_error`, `random_sets4`, `bi_late_answer_reuse`, `bi_late_resp_reuse`, `bi_storm_min_timeout`, `bi_storm_reset_timeout` |
| LLC tags with SECDED and RRIP; LLC data in four one-port banks with SECDED per 64-bit chunk and a four-entry queue of error write-backs, so every bad chunk is written back, counted and logged once | `unit_llt`, `unit_lld`, `rs_llc_hit`, `lld_ue_scrub_demand` |
| AXI4 master with 48 read slots and a 32-line write queue, read-after-write and write-after-write holds, memory-to-requester streaming, AXI errors to poison, B-error restore that waits while its line is being back-invalidated and yields to a newer write or owner and waits for the tracker that waited for the write, one restore in flight at a time, a UD grant to a core made owner while a write of its line is queued, a CleanShared that recalls the owner it left clean when the write of the owner's data fails or its wait times out, a restore that waits for a back-invalidation entry to free, and every dropped memory beat logged `AXI_LATE` with its own fields | `unit_mem`, `axi_rerr`, `axi_berr_victim`, `axi_berr_held_read`, `axi_berr_restore_replay`, `berr_newer_writeback`, `berr_newer_upgrade`, `berr_upgrade_owner_dirty`, `berr_uc_silent_drop`, `berr_two_restores`, `berr_clean_shared_drop`, `berr_clean_shared_write`, `berr_clean_shared_llc`, `clean_shared_silent_recall`, `clean_shared_recall_evicted`, `berr_clean_shared_owner`, `berr_held_read_kinds`, `berr_lines_random`, `berr_restore_bi_owner`, `berr_bi_buffer`, `berr_bi_buffer_lost` |
| Line buffers with byte strobes and poison merging, close of missing data, stray and stale beats dropped (data from a node other than the expected sender included), an event queue in front of the RAS log, ALU writes that take turns with memory returns, and a completion generator that sends a read served dirty as UD from its first beat and whose timeout close of a streamed read sends only the beats that memory has not sent | `unit_dbuf`, `unit_cmp`, `io_partial_write_miss_poison`, `extra_beats`, `dat_wrong_node`, `axi_late_detached`, `axi_late_rresp` |
| Far atomics (add, swap, CAS, signed and unsigned min and max, 32 and 64 bits) in an ALU that starts one operation per cycle, and 40 exclusive monitors | `unit_amo`, `unit_excl`, `atomic_modified`, `atomic_distinct`, `excl_pair`, `excl_monitor_clears`, `excl_store_unlisted`, `bi_victim_while_excl` |
| Snoop engine with fan-out to 32 cores | `unit_snp`, `ru_31_sharers` |
| RAS: per-class counters, first error, 8-entry log, interrupt, scrubber for the SF, the LLC tags and the LLC data | `unit_regs`, `unit_llt`, `unit_lld`, `registers`, `malformed_mix`, `scrub_errors`, `scrub_demand_race`, `lld_dirty_ue_read`, `lld_clean_ue_once`, `write_queue_ecc`, `line_buffer_ue`, `lld_ue_scrub_demand`, `lat_llc_hit_ecc` |
| APB4 registers and performance counters | `unit_regs`, `registers` |


## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Unloaded LLC-hit read, REQ flit in to first DAT flit out | 13 cycles, also with the scrubber at its fastest interval and with a correctable error in the tag and in the data | at most 14 | `make test` (`lat_llc_hit`, `lat_llc_hit_scrub`, `lat_llc_hit_ecc`) |
| 32 cores, LLC-hit reads at uniform random addresses | 0.500 lines per cycle, 0.472 with the scrubber at its fastest interval | at least 0.45 | `make test` (`bw_llc_hit`, `bw_llc_hit_scrub`) |
| 32 cores doing atomics on one line, worst request, 1 / 2 / 4 outstanding per core | 745 / 1,471 / 2,943 cycles | at most 3,000 | `make test` (`atomic_contention_1`, `_2`, `_4`) |
| Two agents injecting one malformed message per 100 | every injection logged in its class, reclaimed grants as the reference monitor predicts, all 64 trackers free at drain | as stated | `make test` (`malformed_mix`) |
| Completion of every accepted request | within the bound of the specification in every passing test; least margin 1,197 cycles (`snp_data_timeout_clean`) | within the bound | `make test` (reference monitor) |
| Line and branch coverage, unit and top-level tests merged | 99.7% of lines (4,399 of 4,413), 99.4% of branches (1,791 of 1,802), 88 of 88 cover points of the test plan, 4 exclusions, on commit 323337b | 90%, every cover point | `make coverage` |
| Formal proofs | 94 property rows proved on commit dcb6cac, none bounded, the grant order of `vh_arb` and the tracker CAM among them by k-induction | all proved | `make formal` |
| Mutants | 30 of 30 killed, none waived, on commit 323337b (M26 now by `lld_clean_ue_once`) | 30 of 30, at most two waived | `make mutants` |
| Checker faults | F1 to F5 (`dv/mutants/checkers.tsv`), run on their own: each stopped by the assertion its row names | every named assertion fires | `make mutants` |
| Protocol models | message model 3,871,094 states in 198 s, pipeline model 1,923,988 states in 43 s, no error, at a load average near 9, on commit 60fb38c (the models have not changed since) | no error, five minutes on 2 cores | `make model JOBS=2` |
| Full-size slice, worst setup slack before placement | +3.9 ps, no failing endpoint of 136,577, on commit f69e3d5 (its RTL is that of this release); 664,590 cells (69,763 flops) and 517 macros, 625,878 um2 of which 542,334 in macros, 44 minutes | 0 ps or more | `make synth` |
| Unit layouts at `SET_W=6` | 12 of 38 units and submodules passed with figures and one more without them, 1 failed (hold at BC, -2.8 ps), 24 without a figure; see the table below and known issues | every unit passes | `make pnr UNIT=<unit>`, table below |
| Gate-level netlist at `SET_W=6` | on the netlist of commit 342ccd9, every control output known from the third cycle of reset in Icarus; `lat_llc_hit` on the netlist fails during reset from random flop state, and passes from all-0 and all-1 state at 13 cycles (see known issues) | control outputs known after reset, one top-level test passes | `make gate` |
| `.ci/run` wall time, 6 CPUs / 2 CPUs | 6 CPUs, commit 323337b (this tree's RTL and tests): lint 206 s, elab 102 s, formal 396 s (94 proved), test 912 s (228 passed, 0 failed, 7 known), coverage 9 s, mutants 437 s, all passing, 1,354 s (23 minutes) in all, lint, elab and formal beside the test builds. 2 CPUs: 47 min on commit dcb6cac (lint 344 s, elab 199 s, formal 657 s, test 2,012 s, mutants 818 s), where test, coverage and mutants failed on `unit_mem`, from a change since taken out | about half an hour, at most 120 minutes | `.ci/run` in a fresh clone with an empty HOME, under `taskset -c 2-7` / `taskset -c 0,1` |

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
| `vh_egr` | 2,551 | 687 | +1,437 | +12.4 | 0 | 97 | passed, before per-corner reporting (worst of both corners) |
| `vh_regs` | 4,811 | 1,338 | +955 | +21.9 | 0 | 128 | passed, before the register floors (worst of both corners) |
| `vh_ing` | 7,514 | 2,372 | +546 | +7.9 | 0 | 171 | passed (worst of both corners) |
| `vh_amo` | 12,482 | 5,054 | +895 / +1,532 | +16.8 / -2.8 | 0 | 145 | failed hold at BC on commit 22423c7; the second run, with the 25 ps hold margin, has not been made |
| `vh_excl` | 12,208 | 4,036 | +946 / +1,111 | +27.0 / +18.0 | 0 | 141 | passed, commit 22423c7 |
| `vh_ras` |  |  |  |  |  |  | killed out of memory in detailed routing three times, no figure |
| `vh_llt` |  |  |  |  |  |  | stopped to leave memory to other runs, no figure |
| `vh_cmp` |  |  |  |  |  |  | killed out of memory in detailed routing, no figure |
| `vh_arb` |  |  |  |  |  |  | not run to the end, no figure |
| `vh_trk_address` |  |  |  |  |  |  | not run |
| `vh_trk_request` |  |  |  |  |  |  | not run |
| `vh_trk_result` |  |  |  |  |  |  | not run |
| `vh_trk_pin` |  |  |  |  |  |  | not run |
| `vh_trk_cam` |  |  |  |  |  |  | not run |
| `vh_trk_p0` |  |  |  |  |  |  | first run stopped at pin placement (3,548 pins at 40% utilization); the run at 30% had not finished |
| `vh_trk_hold` |  |  |  |  |  |  | not run |
| `vh_trk_wait` |  |  |  |  |  |  | not run |
| `vh_trk_pend` |  |  |  |  |  |  | not run |
| `vh_dir_stage` |  |  |  |  |  |  | not run |
| `vh_sf_pipe` |  |  |  |  |  |  | not run |
| `vh_sf_bi` |  |  |  |  |  |  | stopped twice in detailed routing to free memory, no figure |
| `vh_dbuf_read` |  |  |  |  |  |  | not run |
| `vh_dbuf_arm` |  |  |  |  |  |  | run not finished |
| `vh_dbuf_place` |  |  |  |  |  |  | run not finished |
| `vh_mem_wq` |  |  |  |  |  |  | not run |
| `vh_mem_rtn` |  |  |  |  |  |  | passed (flow exit 0) on commit 0164f6d; its figures were lost with the run folder |
| `vh_mem_ev` | 1,660 | 1,689 | +1,504 / +1,648 | +33.5 / +18.5 | 0 | 14 | passed, commit 0164f6d |
| `vh_mem_rows` |  |  |  |  |  |  | not run |
| `vh_mem_serve` | 460 | 85 | +581 / +928 | +39.7 / +29.8 | 0 | 3 | passed, commit 342ccd9 |
| `vh_mem_slots` | 5,004 | 1,920 | +494 / +888 | +49.0 / +31.6 | 0 | 53 | passed, commit b22a051 |
| `vh_mem_axi_addr` | 71 | 17 | +1,159 / +1,209 | +22.1 / +19.7 | 0 | 87 | passed, commit b4afb9d |
| `vh_lld_rtn` |  |  |  |  |  |  | not run |
| `vh_lld_fill` |  |  |  |  |  |  | not run |
| `vh_lld_scrub` | 793 | 199 | +1,134 / +1,544 | +18.1 / +15.5 | 0 | 102 | passed, commit b4afb9d |
| `vh_snp_jobs` |  |  |  |  |  |  | not run |
| `vh_snp_rsp` | 1,974 | 495 | +475 / +905 | +37.9 / +25.8 | 0 | 11 | passed, commit 0164f6d |
| `vh_snp_send` | 2,116 | 1,740 | +274 / +793 | +40.0 / +18.6 | 0 | 17 | passed, commit 342ccd9 |
| `vh_snp_report` | 1,898 | 471 | +166 / +749 | +39.8 / +26.9 | 0 | 12 | passed, commit 0164f6d |

## Build and test

The tools are Verilator 5, slang, Yosys with read_slang, SymbiYosys with bitwuzla, Verible
and rumur, and the OpenROAD flow with ASAP7 for `make synth`, `make pnr` and `make gate`.

| Command | What it does |
|---|---|
| `make test` | builds and runs every unit test and every top-level test from random initial state, and prints `N passed, N failed`; tests in `dv/tests/known_issues.txt` are reported but do not fail the run |
| `make lint` | Verilator `-Wall` and slang at full size and at `SET_W=6`, with and without the checkers, and the Verible format check |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make formal` | every SymbiYosys proof in `dv/formal`; fails on anything but a proof |
| `make coverage` | merges the coverage files of `make test`, fails under 90% or on an unhit cover point of the test plan; a known failing run that stopped on an assertion leaves no file and is named and left out |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv`, each applied to a copy |
| `make sweep` | the random tests over the seeds of `dv/tests/sweep.txt` (outside CI) |
| `make model` | the two protocol models under rumur (outside CI) |
| `make synth` | ASAP7 synthesis of the full slice and its timing report (outside CI); `UNIT=vh_snp` for one unit |
| `make pnr` | layout unit by unit at `SET_W=6` (outside CI); `UNIT=vh_excl` for one unit |
| `make gate` | the slice's netlist at `SET_W=6` from unknown state through reset in Icarus, then one top-level test on it in Verilator (outside CI) |
| `.ci/run` | installs what it needs, then lint, elab, formal, test, coverage and mutants |

After `make test`, one top-level test runs as `build/test/tb_top/Vtb_top +test=<name>
+seed=<n>`, and `+trace` prints every flit. `make test` and `make mutants` use as many jobs
as `nproc` reports (`JOBS=4` overrides it).

## Release status

This is not release 1.0. Between the design and the release stand the layouts of the
units and submodules without a passing `make pnr` run, the assembly of the laid-out parts
of the six large units, the top-level test on the gate-level netlist, which fails during
reset from random flop state, and the slice's dependence on every core answering every
snoop, without which trackers and SF lines can be held for good.

## Known issues

Each line names a failing test, a missed target, a feature not yet built or a weakness
found by review, with its reason.

- `.ci/run` passed on commit 323337b on 6 CPUs in 23 minutes, but the 2-CPU time of this
  tree is not measured. The last 2-CPU run (commit dcb6cac, 47 minutes) failed `unit_mem`,
  from a change since taken out.
- Of the 38 units and submodules of the layout table, 12 have passed `make pnr` with their
  figures, on the commits the table names, and one (`vh_amo`) failed hold at BC by 2.8 ps before the
  hold margin was raised, its second run not made. The others have no figure: runs killed
  when the machine ran out of memory (`vh_ras` three times, `vh_cmp`), stopped to free
  memory (`vh_llt`, `vh_sf_bi` twice), not finished (`vh_trk_p0`, `vh_dbuf_arm`,
  `vh_dbuf_place`) or not run, because a layout of 12,000 cells takes about two and a half
  hours on this shared machine. The assembly of the laid-out submodules of the six large
  units is not built. `vh_mem_rtn` passed on commit 0164f6d but its figures were lost with
  its run folder.
- The full-size slice meets 400 MHz before placement by only 3.9 ps (`make synth`). The
  worst path runs from the LLC data return stage to the line buffer read address, and 835
  ps of it is the last gate driving the 32 read-address pins of the line buffer RAM with
  no buffer, which placement will improve but which the RTL does not yet split.
- `make gate` fails. On the netlist of commit 342ccd9 the reset check in Icarus passed (every
  control output known from the third cycle of reset, initialization done 80 cycles after
  reset), but `lat_llc_hit` on the flattened netlist in Verilator fails during reset when
  every flop starts at a random value: at cycle 5 the reference monitor sees a link credit,
  a mesh flit and an AXI W valid while `rst_n` is low. Started with every flop at 0 or at 1
  the same binary passes, with the LLC-hit latency at 13 cycles. The cause, in the netlist,
  its flattening or its Verilator model, has not been found.
- The reference monitor does not check the order of grants between classes. The bound
  assertion `a_grant_order` in the arbiter's checker and the arbiter proof do.
- The slice is far larger than its arrays need. The largest parts are the tracker entries
  (the three field stores come to 53,752 cells at `SET_W=6`), the SF, `vh_snp` and `vh_mem`.
  Most of `vh_snp` is its two vectors per job (unanswered and sent, 4,608 flip-flops), which
  are written for up to three jobs and read for four in every cycle, so they cannot sit
  behind a one-read, one-write RAM.
- A core must answer every snoop in the end, as the specification requires. A core that
  never answers keeps each tracker that snooped it out of allocation for good, and once it
  owes every generation of every free back-invalidation entry, no SF line that lists it can
  be evicted, so such a set replays its requests without bound. Enough silent cores starve
  the slice, and the completion bound does not cover them. A duplicate or forged SnpResp
  that names an owed HTID clears the core's debt early, and SnpData beats that come after
  their SnpResp are dropped as stale only until the tracker has freed four more times. No
  top-level test has a core answer a tracker snoop late and then sees the tracker reused.
- A B-error restore that waits for the back-invalidation buffer holds every other restore
  pass, because the tracker can hold the requests of only one line. When the write of a
  CleanShared's owner data fails or its wait times out, the owner is recalled and loses its
  copy even when the write succeeds later.
- The line buffers queue up to eight events for the log behind the one on offer, so a long
  enough burst of strays, stale beats and late memory beats is counted in full but logged
  only in part, as the specification allows. Memory returns and ALU writes wait while LLC
  returns and inbound beats take both halves of the buffer in every cycle, which has not
  been shown to be bounded. While an LLC data write-back waits, every demand read is held.
  The specification leaves open what an uncorrectable line-buffer or write-queue error
  becomes beyond poison, so `line_buffer_ue` checks only that bad data never arrives
  unpoisoned. A CleanShared whose owner sent only half its promised data writes nothing
  and drops the half that came.
- With the shares adding up to 63 or more every share-0 class is served through one pool
  tracker (as specified, but slow: `retry_mixed_extreme` measures 34,299 cycles for the
  worst such read).
- The reference monitor takes a back-invalidation job to start at most 16 free SNP cycles
  before its first snoop (the specification does not state this delay), checks the
  `UNCONTAINED` count only as a lower bound rather than record by record, and does not check
  the grant order between QoS classes, which only the arbiter's own checker does. Grant
  reclaims happen in few of the random runs.
- F2 and F3 each need a build of the top-level testbench in `make mutants`. The checker
  of `a_bi_snoop_unowed` is bound only at the slice top, and `unit_cmp` drives the tracker's
  headers itself, so no tracker fault reaches `a_rewrite_ud` there. F1 stops `unit_sf` on
  `a_job_skips_owed` in the cycle in which the testbench's own job check also reports it.
- `vh_trk` and `vh_trk_seq` are past the 600-line size at which a module should be split;
  port lists and instance connections are most of their lines, and `duplicates` finds
  little else than such pass-through port groups between `vh_home`, `vh_trk`,
  `vh_dir_stage` and `vh_trk_seq`, and the three bank instances of `vh_snp`. The `vh_snp`
  checker reaches into those banks by instance name, and the back-invalidation bank keeps
  owner and forward fields that it never reads.
- The seed sweep (`make sweep`) has been run in parts and not as a whole on this tree: 252
  runs (seeds 2 to 20 of the `mix_*` tests, seeds 31 to 50 of the other random tests)
  before the last monitor and arbiter fixes, of which the 28 that failed were run again
  afterwards, and only `mix_qos_regs` seeds 1 and 13 still failed. Those two pass since the
  arbiter restarts its aging counts when it takes up a new `QOS_SHARE` or `QOS_AGING`.
- The message model is cut to fit five minutes on 2 threads. It loses snoops of one
  back-invalidation per run and fails one victim write per run, each only while no other
  request is in flight, and then sends one request at a time. It issues a writeback, evict
  or exclusive request only while nothing else is in flight, and evicts from the SF or LLC
  only beside at most one request. It has no back-invalidation generations.
