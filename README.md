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
| Request arbiter: per-class tracker shares with a pool of at least one tracker, RetryAck and PCrdGrant in retry order with a per-requester overflow count that never stalls the REQ path, aging across four QoS classes with register floors that keep every class served, grants used in the order they left, grant reclaim, late grants, prefetch decline | `unit_arb`, `retry40`, `retry_qos0_4`, `retry_mixed_extreme`, `qos_aging_zero`, `qos_aging_zero_load`, `prefetch` |
| 64 trackers with an address CAM, per-line wait chains that keep completion order per line, pinned ways, timeouts that close missing data poisoned (a silent owner's data counted as lost), and the directory pipeline with its set interlock and replays | `unit_trk`, `atomic_then_mixed`, `malformed_mix_qos0`, `missing_write_data`, `missing_snoop_data_fwd`, `missing_atomic_operand`, `fill_full_set`, `fill_closed_by_timeout`, `snp_data_timeout_owner`, `mem_timeout_reuse` |
| Every opcode of the specification, with forwarding, WriteBack-pending and pass-dirty rules | directed tests, `random_sets*` |
| Snoop filter, 1,024 sets x 16 ways, SECDED with the tag word kept twice, pseudo-LRU preferring few sharers, 8-entry back-invalidation buffer with a timeout of at least three ticks and its own reinstall pass, which names as owner only a silent owner of the evicted line, lists the silent cores as sharers when dirty data came home or the LLC holds the line dirty, and takes home SnpData whose SnpResp never counted, logging `UNCONTAINED` for the chunks it poisons | `unit_sf`, `unit_regs`, `bi_half_data_uncounted_resp`, `bi_victim_req`, `bi_lost_response`, `bi_timeout_multi`, `bi_timeout_dirty_home`, `bi_timeout_dirty_owner`, `bi_dropped_resp_data`, `missing_snoop_data_bi`, `sf_tag_double_error`, `random_sets4`, `bi_storm_min_timeout`, `bi_storm_reset_timeout` |
| LLC tags with SECDED and RRIP; LLC data in four one-port banks with SECDED per 64-bit chunk | `unit_llt`, `unit_lld`, `rs_llc_hit` |
| AXI4 master with 48 read slots and a 32-line write queue, read-after-write and write-after-write holds, memory-to-requester streaming, AXI errors to poison, B-error restore that yields to a newer write or owner, and a UD grant to a core made owner while a write of its line is queued | `unit_mem`, `axi_rerr`, `axi_berr_victim`, `axi_berr_held_read`, `axi_berr_restore_replay`, `berr_newer_writeback`, `berr_newer_upgrade`, `berr_upgrade_owner_dirty` |
| Line buffers with byte strobes and poison merging, close of missing data, stray and stale beats dropped (data from a node other than the expected sender included), completion generator | `unit_dbuf`, `io_partial_write_miss_poison`, `extra_beats`, `dat_wrong_node` |
| Far atomics (add, swap, CAS, signed and unsigned min and max, 32 and 64 bits) in an ALU that starts one operation per cycle, and 40 exclusive monitors | `unit_amo`, `unit_excl`, `atomic_modified`, `atomic_distinct`, `excl_pair` |
| Snoop engine with fan-out to 32 cores | `unit_snp`, `ru_31_sharers` |
| RAS: per-class counters, first error, 8-entry log, interrupt, scrubber for the SF, the LLC tags and the LLC data | `unit_regs`, `unit_llt`, `unit_lld`, `registers`, `malformed_mix`, `scrub_errors`, `scrub_demand_race`, `lld_dirty_ue_read`, `lld_clean_ue_once`, `write_queue_ecc`, `line_buffer_ue`, `lld_ue_scrub_demand` |
| APB4 registers and performance counters | `unit_regs`, `registers` |


## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Unloaded LLC-hit read, REQ flit in to first DAT flit out | 13 cycles, also with the scrubber at its fastest interval | at most 14 | `make test` (`lat_llc_hit`, `lat_llc_hit_scrub`) |
| 32 cores, LLC-hit reads at uniform random addresses, 20,000 cycles | 0.500 lines per cycle; 0.471 with the scrubber at its fastest interval, whose walk of the slice then ends after 70,941 cycles (bound 249,856) | at least 0.45 | `make test` (`bw_llc_hit`, `bw_llc_hit_scrub`) |
| 32 cores doing atomics on one line, worst request, 1 / 2 / 4 outstanding per core | 745 / 1,471 / 2,943 cycles | at most 3,000 | `make test` (`atomic_contention_1`, `_2`, `_4`) |
| Two agents injecting one malformed message per 100 | every injection logged in its class, all 64 trackers free at drain | as stated | `make test` (`malformed_mix`) |
| Completion of every accepted request against the bound of the specification | longest 1,795 cycles (`retry40`, bound 123,660); closest 1,830 cycles against a bound of 1,868 (`mem_timeout_reuse`) | within the bound | `make test` (reference monitor) |
| Random tests over 50 seeds each (`random_sets4`, `16`, `64`, `1024`, `bank_mix`, `malformed_mix`, `malformed_mix_qos0`) | 344 of 350 passed; the 6 failing `malformed_mix` seeds pass after the arbiter fix, the other 344 not rerun since | every seed passes | `make sweep` |
| RTL line and branch coverage, unit and top-level tests merged | 99.6% of lines, 99.0% of branches, 88 of 88 cover points of the test plan, 4 exclusions | 90%, every cover point | `make coverage` after `make test` |
| Formal proofs | 80 property rows proved, the retry order of `vh_arb_owed` unbounded, the tracker CAM bounded at depth 10 | all proved | `make formal` |
| Mutants | 30 of 30 killed, none waived | 30 of 30, at most two waived | `make mutants` |
| Protocol models | message model 6,479,078 states, no error, in 566 s run on its own at a load average of about 44; in `make model JOBS=2` at that load it was stopped at the 300-second limit, as was the model before the B error was added (6,212,105 states, 295 s at a load of about 20); pipeline model in 106 s, no error | no error, five minutes on 2 cores | `make model JOBS=2` |
| Full-size slice before the P1 set copies and the LLC data macro change: cells, area, worst setup slack before placement | 676,812 cells (67,933 flops, 773 macros), 732,331 um2 (648,121 in macros), -1,981 ps with 2,566 of 177,080 endpoints failing | 0 ps or more | `make synth` |
| LLC data unit with 2,048-row macros | 46,054 cells and 439,118 um2, from 127,457 cells and 553,841 um2 | none stated | `make synth UNIT=vh_lld` |
| Unit layouts at `SET_W=6` | `vh_egr`, `vh_regs` and `vh_ing` pass signoff (worst setup +546 ps, worst hold +7.9 ps, no router DRC violation); the other twelve units have no finished layout | every unit passes | `make pnr UNIT=<unit>` |
| Gate-level netlist at `SET_W=6` | from unknown state in Icarus, every control output known from the third cycle of reset, initialization done 80 cycles after reset; the top-level test on the netlist not run yet | control outputs known after reset, one top-level test passes | `make gate` |
| `.ci/run` wall time, 6 CPUs / 2 CPUs | 34 min 45 s on 6 CPUs, every step passing but `make test`, whose three failures were then listed as known issues; the 2-CPU run was not measured, because the one started beside it stopped at once on the package manager's lock | about half an hour | `.ci/run` under `taskset -c 2-7` / `taskset -c 0,1`, empty HOME, fresh clone |

The CI time was taken while layouts, a synthesis and the gate-level check ran on the
machine. The last 2-CPU figure, 26 min 46 s, was measured before the seeds, proofs and lint
pass of this release were added.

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
into `build/ccache` at `-O1`, in small files that are compiled one by one. Because of
the cache, a mutant build recompiles only the files that its changed line reaches, which
is usually one. A test that runs into the time limit of `scripts/run_tests.py` is
reported as timed out, and a mutant whose test times out is not counted as killed.

## Release status

This is not release 1.0. Between the design and the release stand the full-size timing at
400 MHz, the layouts of twelve units, the top-level test on the gate-level netlist, and the
weaknesses in the known-issues list that can lose data (the silent drop of the clean copy
that a CleanShared leaves with the owner when its memory write fails).

## Known issues

Each line names a failing test, a missed target, a feature not yet built or a weakness
found by review, with its reason. `doc/implementation.rst` has the synthesis and layout
detail.

- Timing at 400 MHz is met by every unit on its own (`make synth UNIT=...`) but not in the
  full-size slice before placement. The last full-size run (`make synth`, made before the
  P1 set copies) gave -1,981 ps with 2,566 failing endpoints, 2,532 of them from the seven
  low bits of the P1 set register in `vh_trk_p0` with about 360 loads each. That register
  now has seven copies, one per consumer group, which survive synthesis, but a full-size
  run with them was not finished, so whether they clear those paths is not shown. The
  other 34 failing endpoints run from `u_amo/op_pending` into the read port of `u_dbuf`
  (-250 ps), across two units that each use most of the period, and are not fixed.
- The RTL fixes of this release to `vh_arb`, `vh_dbuf`, `vh_mem`, `vh_regs`, `vh_sf` and
  `vh_trk` have not been synthesized. `vh_arb` met the clock on its own by only +81 ps
  before its grant order table was added, and `vh_trk` by +49.9 ps before its restore and
  replay terms.
- Not every unit has been through `make pnr`. Three units pass (`vh_egr`, `vh_regs`, `vh_ing`). `vh_amo`, `vh_excl`, `vh_cmp`, `vh_ras` and `vh_llt` were stopped before routing finished, and `vh_arb` has not been run. The units over about 40,000
  cells at `SET_W=6` (`vh_trk`, `vh_sf`, `vh_dbuf`, `vh_mem`, `vh_snp`, `vh_lld`) are to be
  laid out submodule by submodule, which has not been run, and the assembly of the
  laid-out units is not built.
- The gate-level check (`make gate`) was run on a netlist of the tree before this release's
  RTL fixes, and only its reset check has passed. The first flattening skipped the modules
  of the netlist that still held processes and was stopped; the target now runs `proc`
  before flattening, and the flattening and the top-level test on the netlist have not been
  run since.
- The slice is far larger than its arrays need. The largest parts are the tracker entries
  (`vh_trk`, about 162,000 cells on its own), the SF, `vh_snp` and `vh_mem`. Most of
  `vh_snp` is its two vectors per job (unanswered and sent, 4,608 flip-flops), which are
  written for up to three jobs and read for four in every cycle, so they cannot sit behind
  a one-read, one-write RAM.
- A CleanShared whose owner sends dirty data home leaves that owner in UC, and the data goes
  to memory. When the write gets a B error, the restore pass finds the owner and yields, so
  the owner holds the only good copy as a clean line, and a silent drop of it loses the line
  without poison. The B error itself is logged as uncontained. `berr_clean_shared_drop`
  fails on this (known issues).
- The specification leaves open what an uncorrectable line-buffer or write-queue error
  becomes beyond poison, so `line_buffer_ue` checks only that bad data never arrives
  unpoisoned.
- In the line buffers, ALU writes wait while a memory return is queued, and of several
  stale beats dropped while strays arrive every cycle only the first is logged (all are
  counted).
- The testbench takes a read closed by the tracker timeout as such only when its whole line
  is zero and poisoned. A streamed read whose timeout falls between its beats gets memory's
  beat 0 and a poisoned zero beat 1, as specified, and fails the reference read check
  (`axi_late_detached +kinds=d`, seed 1). The listed runs of `axi_late_detached` and
  `axi_late_rresp` pass.
- With the shares adding up to 63 or more every share-0 class is served through one pool
  tracker (as specified, but slow: `retry_mixed_extreme` measures 34,299 cycles for the
  worst such read).
- A full SF set whose back-invalidations keep timing out cycles its lines through the
  back-invalidation buffer, because each reinstall evicts another line, and requests to
  the set replay without bound. A write of less than 3 to `BI_TIMEOUT` stores 3, so a job
  lasts at least two ticks, but a `tick_div` shorter than the time a back-invalidation
  takes to collect its SnpResps, or a core that never answers, can still start such a
  storm. `bi_storm_min_timeout` and `bi_storm_reset_timeout` drive one with silent cores
  and pass, with the reference monitor still holding every read to the completion bound.
  With a 16-cycle tick (`+tick=16`, seed 1) both pass as well. With `BI_TIMEOUT` read back
  as 3 the longest read took 1,524 cycles against its bound of 1,932, and at the reset
  value 1,025 against 2,700.
- A back-invalidation entry has a 2-bit generation, so an entry whose jobs keep timing out
  snoops a core again with the same HTID after four uses, while a silent core may still owe
  the SnpResp of the first. A late SnpResp would then count for the newer job. An earlier
  version of the storm tests with a 16-cycle tick stopped on the monitor's check for this.
- `malformed_mix` reads the `GRANT_RECLAIM` count, and the reference monitor checks it
  against the grants it saw go unused. Whether that catches the arbiter fault that the seed
  sweep found has not been tried on a copy of the tree with the fault.
- `vh_trk` (964 lines) and `vh_trk_seq` (749, of which 547 follow the port list) are past
  the 600-line size at which a module should be split. Port lists and instance connections
  are most of their lines.
- The atomic chain step measures 23 cycles at the ports, which the completion bound uses,
  and the architecture document still gives the 20-cycle budget of the plan.
- `make model JOBS=2` fails: the message model was stopped at its 300-second limit at a load
  average of about 44 on 8 cores. It finishes without the limit (566 s). The model before
  the failed victim write was added took 295 s at a load of about 20 and was also stopped at
  the limit at a load of about 44. The present model has 4.3% more states and has not been
  run on a less loaded machine.
- The message model loses snoops of one back-invalidation per run, only while no request is
  in flight, and sends one request at a time after the first loss, so that it finishes in
  five minutes on 2 threads. Requests racing a lost snoop and its reinstall are not checked.
  In the same way it fails one victim write per run, in a run without lost snoops, and then
  sends one request at a time, so two requests racing the failed write are not checked.
- Only the tracker CAM proof is bounded (depth 10), and the class shares, pool and aging
  of `vh_arb` have no proof.
