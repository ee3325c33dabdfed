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
`doc/implementation.rst`. Software sees the registers through `sw/vh_regs.h`.


## Features

| Feature | Checked by |
|---|---|
| Four credited mesh channels, REQ decode and the malformed-input filter on every inbound channel with per-class logging | `unit_ing`, `malformed_mix`, `rsp_unknown_opcode`, `no_credit_snp_rsp_dat`, `snpresp_bad_state`, `compack_wrong_node` |
| Request arbiter: per-class tracker shares with a pool of at least one tracker, RetryAck and PCrdGrant in retry order with a per-requester overflow count that never stalls the REQ path, aging across four QoS classes with register floors that keep every class served, grants used in the order they left, grant reclaim, late grants, prefetch decline | `unit_arb`, `retry40`, `retry_qos0_4`, `retry_mixed_extreme`, `qos_aging_zero`, `qos_aging_zero_load`, `prefetch`, `malformed_mix` (reclaim count), `make formal` (grant order) |
| 64 trackers with an address CAM, per-line wait chains that keep completion order per line, pinned ways, timeouts that close missing data poisoned (a silent owner's data counted as lost, and a CleanShared left with the owner's data unwritten answered DERR), and the directory pipeline with its set interlock and replays | `unit_trk`, `atomic_then_mixed`, `malformed_mix_qos0`, `missing_write_data`, `missing_snoop_data_fwd`, `missing_atomic_operand`, `fill_full_set`, `fill_closed_by_timeout`, `snp_data_timeout_owner`, `snoop_timeout_owner`, `snoop_timeout_sharer`, `snp_data_timeout_clean`, `clean_shared_owner_timeout`, `mem_timeout_reuse` |
| Every opcode of the specification, with forwarding, WriteBack-pending and pass-dirty rules | directed tests, `random_sets*` |
| Snoop filter, 1,024 sets x 16 ways, SECDED with the tag word kept twice, pseudo-LRU preferring few sharers, 8-entry back-invalidation buffer with a timeout of at least three ticks and its own reinstall pass, which names as owner only a silent owner of the evicted line, lists the silent cores as sharers when dirty data came home or the LLC holds the line dirty, and takes home SnpData whose SnpResp never counted, logging `UNCONTAINED` for the chunks it poisons. The generation of a timed-out job stays out of use until its silent cores have answered or its quarantine has run out | `unit_sf`, `unit_regs`, `bi_half_data_uncounted_resp`, `bi_victim_req`, `bi_lost_response`, `bi_timeout_multi`, `bi_timeout_dirty_home`, `bi_timeout_dirty_owner`, `bi_dropped_resp_data`, `missing_snoop_data_bi`, `sf_tag_double_error`, `sf_tag_copy_error`, `random_sets4`, `bi_storm_min_timeout`, `bi_late_answer_reuse`, `bi_late_resp_reuse` (`bi_storm_reset_timeout` misses its completion bound, see known issues) |
| LLC tags with SECDED and RRIP; LLC data in four one-port banks with SECDED per 64-bit chunk and a four-entry queue of error write-backs, so every bad chunk is written back, counted and logged once | `unit_llt`, `unit_lld`, `rs_llc_hit`, `lld_ue_scrub_demand` |
| AXI4 master with 48 read slots and a 32-line write queue, read-after-write and write-after-write holds, memory-to-requester streaming, AXI errors to poison, B-error restore that waits while its line is being back-invalidated and yields to a newer write or owner and waits for the tracker that waited for the write, one restore in flight at a time, a UD grant to a core made owner while a write of its line is queued, a CleanShared that takes its line back from the owner it left clean when the write of the owner's data fails, and every dropped memory beat logged `AXI_LATE` with its own fields | `unit_mem`, `axi_rerr`, `axi_berr_victim`, `axi_berr_held_read`, `axi_berr_restore_replay`, `berr_newer_writeback`, `berr_newer_upgrade`, `berr_upgrade_owner_dirty`, `berr_uc_silent_drop`, `berr_two_restores`, `berr_clean_shared_drop`, `berr_restore_bi_owner`, `berr_bi_buffer`, `berr_bi_buffer_lost` |
| Line buffers with byte strobes and poison merging, close of missing data, stray and stale beats dropped (data from a node other than the expected sender included), completion generator, whose timeout close of a streamed read sends only the beats that memory has not sent | `unit_dbuf`, `unit_cmp`, `io_partial_write_miss_poison`, `extra_beats`, `dat_wrong_node`, `axi_late_detached`, `axi_late_rresp` |
| Far atomics (add, swap, CAS, signed and unsigned min and max, 32 and 64 bits) in an ALU that starts one operation per cycle, and 40 exclusive monitors | `unit_amo`, `unit_excl`, `atomic_modified`, `atomic_distinct`, `excl_pair` |
| Snoop engine with fan-out to 32 cores | `unit_snp`, `ru_31_sharers` |
| RAS: per-class counters, first error, 8-entry log, interrupt, scrubber for the SF, the LLC tags and the LLC data | `unit_regs`, `unit_llt`, `unit_lld`, `registers`, `malformed_mix`, `scrub_errors`, `scrub_demand_race`, `lld_dirty_ue_read`, `lld_clean_ue_once`, `write_queue_ecc`, `line_buffer_ue`, `lld_ue_scrub_demand` |
| APB4 registers and performance counters | `unit_regs`, `registers` |


## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Unloaded LLC-hit read, REQ flit in to first DAT flit out | 13 cycles, also with the scrubber at its fastest interval | at most 14 | `make test` (`lat_llc_hit`, `lat_llc_hit_scrub`) |
| 32 cores, LLC-hit reads at uniform random addresses, 20,000 cycles | 0.500 lines per cycle; 0.471 with the scrubber at its fastest interval, whose walk of the slice then ends after 70,654 cycles (bound 249,856) | at least 0.45 | `make test` (`bw_llc_hit`, `bw_llc_hit_scrub`) |
| 32 cores doing atomics on one line, worst request, 1 / 2 / 4 outstanding per core | 745 / 1,471 / 2,943 cycles | at most 3,000 | `make test` (`atomic_contention_1`, `_2`, `_4`) |
| Two agents injecting one malformed message per 100 | every injection logged in its class, the reclaimed grants counted as the reference monitor predicts, all 64 trackers free at drain | as stated | `make test` (`malformed_mix`) |
| Completion of every accepted request against the bound of the specification | longest 34,478 cycles in `bi_storm_reset_timeout` against its bound of 31,500 (a known failure, see below), otherwise within the bound; least margin 1,165 cycles, an I/O write answered after 8 cycles against a bound of 1,173 (`snp_data_timeout_clean`) | within the bound | `make test` (reference monitor) |
| RTL line and branch coverage, unit and top-level tests merged | 99.6% of lines (4,211 of 4,228), 99.1% of branches (1,686 of 1,702), 88 of 88 cover points of the test plan, 4 exclusions | 90%, every cover point | `make coverage` after `make test` |
| Formal proofs | 94 property rows proved, none bounded, the grant order of `vh_arb` and the tracker CAM among them by k-induction | all proved | `make formal` |
| Mutants | 30 of 30 killed, none waived | 30 of 30, at most two waived | `make mutants` |
| Protocol models | message model with CleanShared 3,871,094 states, no error, in 619 s on its own at a load average near 30; in `make model JOBS=2` at a load average near 21 it was stopped at the 300-second limit after 3,680,000 states, while the pipeline model passed (1,923,988 states in 99 s) | no error, five minutes on 2 cores | `make model JOBS=2` |
| Full-size slice, commit b4afb9d (before this release's RTL changes): cells, area, worst setup slack before placement | 602,988 cells (65,727 flops, 517 macros), 618,722 um2 (542,334 in macros), -230 ps with 33 of 129,747 endpoints failing, all on the ALU read request path that this release registers | 0 ps or more | `make synth` |
| ALU read request path, unit runs | `vh_amo` +635 ps before and +1,222 ps after the registered request; the path into `vh_dbuf` from about 2,640 ps to about 1,500 ps against 2,314 ps | none stated | `make synth UNIT=vh_amo`, `UNIT=vh_dbuf` |
| Unit layouts at `SET_W=6` | `vh_egr`, `vh_regs`, `vh_ing` and the submodules `vh_mem_axi_addr` and `vh_lld_scrub` pass signoff (worst setup +546 ps, worst hold +7.9 ps, no router DRC violation); no other unit has a finished layout | every unit passes | `make pnr UNIT=<unit>` |
| Gate-level netlist at `SET_W=6`, commit b4afb9d | from unknown state in Icarus, every control output known from the third cycle of reset, initialization done 80 cycles after reset; the top-level test on the netlist has not run | control outputs known after reset, one top-level test passes | `make gate` |
| `.ci/run` wall time, 6 CPUs / 2 CPUs | 33 min 45 s on 6 CPUs, every step passing (131 passed, 0 failed, 4 known failures). On 2 CPUs 61 min 30 s, in a run of the tree before the completion-generator change was taken out, in which `unit_dbuf` failed and with it `make coverage`, and every other step passed. Both ran beside layouts, syntheses or the other CI run | about half an hour | `.ci/run` under `taskset -c 2-7` / `taskset -c 0,1`, empty HOME, fresh clone |

## Build and test

The tools are Verilator 5, slang, Yosys with read_slang, SymbiYosys with bitwuzla, Verible
and rumur, and the OpenROAD flow with ASAP7 for `make synth`. Every testbench is built
with line and user coverage, and each test writes its own coverage file for `make coverage`.

| Command | What it does |
|---|---|
| `make test` | builds and runs every unit test and every top-level test from random initial state, and prints `N passed, N failed`; tests in `dv/tests/known_issues.txt` are reported but do not fail the run |
| `make lint` | Verilator `-Wall` and slang on the full-size build and on the reduced build (`SET_W=6`), Verilator and slang with the checkers under `default_nettype none`, and the Verible format check |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make sweep` | runs the random tests over the seeds of `dv/tests/sweep.txt` without coverage (outside CI) |
| `make mutants` | runs the mutant table `dv/mutants/table.tsv` (deliberate test bugs, each applied to a copy) for rows whose test passes |
| `make model` | the two protocol models under rumur (outside CI) |
| `make synth` | ASAP7 synthesis of the full-size slice and its timing report (outside CI); `UNIT=vh_snp` synthesizes one unit as top |
| `python3 syn/table.py` | tabulates cells, flip-flops, logic and macro area, worst setup slack and worst paths of every `make synth` run under `build/syn` |
| `make pnr` | layout unit by unit at `SET_W=6` (outside CI); `UNIT=vh_snp` lays out one unit |
| `make gate` | synthesizes the slice at `SET_W=6`, simulates the netlist from unknown state through reset in Icarus and runs one top-level test on it in Verilator (outside CI) |
| `make coverage` | merges the coverage files that `make test` leaves, prints line and branch coverage per unit and the cover points of the test plan, and fails under 90%, on an unhit cover point or on a file it cannot read |
| `make formal` | every SymbiYosys proof in `dv/formal`, one row per property with its mode, depth and result; fails on anything but a proof |
| `.ci/run` | installs what it needs, then lint, elab, formal, test, coverage and mutants |

One top-level test runs as `build/test/tb_top/Vtb_top +test=<name> +seed=<n>` after
`make test` has built it; `+trace` prints every flit.

`make test` and `make mutants` use as many jobs as `nproc` reports (`JOBS=4` overrides
it). The top-level testbench is built first, with every job, because it is the longest
build, and the unit testbenches are built beside it. The C++ is compiled through ccache
into `build/ccache` at `-O1`, with the generated files joined into groups (30 for the
top level, 10 for a unit) because every file costs about a second for its headers alone.
A file of more than 6 MB is compiled alone at `-O0`, because gcc takes more than nine
minutes for one at `-O1` and 40 s at `-O0`. A mutant build usually compiles one group
again and takes the rest from the cache. A test that runs into the time limit of
`scripts/run_tests.py` is reported as timed out, and a mutant whose test times out is
not counted as killed.

## Release status

This is not release 1.0. Between the design and the release stand a full-size synthesis
of this tree that meets 400 MHz, the layouts of every unit, the top-level test on the
gate-level netlist, and the known weaknesses below that can lose data or break the
protocol: a SnpResp that comes so late that it can still be taken for a newer
back-invalidation job with the same HTID.

## Known issues

Each line names a failing test, a missed target, a feature not yet built or a weakness
found by review, with its reason. `doc/implementation.rst` has the synthesis and layout
detail.

- The full-size slice misses 400 MHz before placement in its second attempt (`make synth`
  on commit b4afb9d): -230 ps, with 33 of 129,747 endpoints failing, all on the path from
  `u_amo/op_pending` into the read port of `u_dbuf`. The first attempt gave -1,981 ps with
  2,566 failing endpoints, and the P1 set copies cleared all but these 33. The ALU read
  request is now registered, which takes that path from about 2,640 ps to about 1,500 ps
  in the unit runs (`make synth UNIT=vh_amo`, `UNIT=vh_dbuf`), but no full-size run of this
  tree has been made, so the fix and this release's other RTL changes are not yet timed in
  the slice.
- Only three units and two submodules have passed `make pnr` (`vh_egr`, `vh_regs`, `vh_ing`,
  `vh_mem_axi_addr`, `vh_lld_scrub`). The runs of `vh_amo`, `vh_excl`, `vh_cmp`, `vh_ras`
  and `vh_llt` did not finish a second time on a machine shared with up to eleven layouts
  and syntheses, `vh_arb` ended in placement, and the six large units are split into
  submodules of which only two are laid out. The submodules of `vh_snp` (the largest is a
  job table bank of 18,965 cells) have been synthesized but not laid out, and the paths that
  cross between them are not timed in the unit runs. The assembly of the laid-out units is
  not built.
- The gate-level check (`make gate`) has no top-level test result. Its netlist is of
  commit b4afb9d, before this release's RTL changes.
- The slice is far larger than its arrays need. The largest parts are the tracker entries
  (the three field stores come to 53,752 cells at `SET_W=6`), the SF, `vh_snp` and
  `vh_mem`. Most of `vh_snp` is its two vectors per job (unanswered and sent, 4,608
  flip-flops), which are written for up to three jobs and read for four in every cycle, so
  they cannot sit behind a one-read, one-write RAM.
- A back-invalidation entry keeps the generation of a timed-out job out of use only until
  the B-th tick after the job ended. A SnpResp that comes later than (2 x B - 1) x D cycles
  after the job start can still count for a newer job of the same generation that waits for
  the same core, and take a core that still holds that job's line out of the SF. The entry
  also withholds the generation from jobs that do not snoop the owing core, which costs
  entries in a storm of silent cores.
- A B-error restore pass whose line is in the back-invalidation buffer retries every 7
  cycles until the entry has finished, which can take two `BI_TIMEOUT` runs, and no other
  restore pass runs meanwhile.
- A full SF set whose back-invalidations keep timing out cycles its lines through the
  back-invalidation buffer, because each reinstall evicts another line, and requests to the
  set replay without bound. A write of less than 3 to `BI_TIMEOUT` stores 3, and the
  specification states when no such storm starts (every SnpResp within (B - 1) x D cycles),
  but a short `tick_div` or a core that never answers can still start one, and the
  completion bound does not cover that set. `bi_storm_min_timeout` and
  `bi_storm_reset_timeout` drive such storms. The first passes. In the second the longest read
  takes 34,478 cycles against its bound of 31,500 since generations of timed-out jobs are
  kept out of use (15,604 before), and the test is listed as a known failure.
- The specification leaves open what an uncorrectable line-buffer or write-queue error
  becomes beyond poison, so `line_buffer_ue` checks only that bad data never arrives
  unpoisoned. A CleanShared whose owner sent only half its promised data writes nothing
  and drops the half that came.
- The line buffers queue up to eight events for the log behind the one on offer, so a long
  enough burst of strays, stale beats and late memory beats is counted in full but logged
  only in part, as the specification allows. While an LLC data write-back waits, every
  demand read is held, and the latency with errors present has not been measured.
- With the shares adding up to 63 or more every share-0 class is served through one pool
  tracker (as specified, but slow: `retry_mixed_extreme` measures 34,299 cycles for the
  worst such read). The arbiter proof holds the shares and `QOS_AGING` fixed, so the grant
  order across a register write, and the wait of a class whose room comes and goes, are
  not proved.
- `malformed_mix` checks the `GRANT_RECLAIM` count against the reference monitor with
  32 cycles of slack around each deadline. Whether that would have caught the arbiter
  fault that the seed sweep found has not been tried.
- The reference monitor sees the write queue only from AWVALID on, so it misses a UC grant
  beside a write that entered the queue before the grant's directory pass but shows on AW
  only after the grant (a victim write held behind an earlier write of its line, for
  example). It takes the start of a back-invalidation job as at most 16 free SNP cycles
  before its first snoop, which the specification does not state, and it does not predict
  the `UNCONTAINED` records of back-invalidations. A tracker HTID reused while a core may
  still owe a SnpResp of the older use is not checked.
- `vh_trk` (964 lines) and `vh_trk_seq` (749, of which 547 follow the port list) are past
  the 600-line size at which a module should be split. Port lists and instance connections
  are most of their lines.
- The seed sweep (`make sweep`) of this tree was stopped after 212 of 350 runs, seeds 1 to 30
  of every random test and seed 31 of two, all of which passed. The `mix_*` tests have run on one seed each.
- `mix_excl_bi` and `mix_short_timeouts` fail on the reference monitor, which puts a core
  back into the SF after its own Evict when an I/O write ahead of the Evict is applied late,
  and takes an accepted I/O write as finished when a back-invalidation of its line starts.
  Both pass without the monitor (`+noref`).
- The message model is cut to fit five minutes on 2 threads. It loses snoops of one
  back-invalidation per run and fails one victim write per run, each only while no other
  request is in flight, and then sends one request at a time. It issues a writeback, evict
  or exclusive request only while nothing else is in flight, and evicts from the SF or LLC
  only beside at most one request. Races of two requests with a lost snoop, a failed write,
  a writeback or an eviction beyond those are not checked.
