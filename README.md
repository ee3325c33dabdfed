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
described in `doc/architecture.rst`, the review of the plan in `doc/design_review.rst`
and the test plan in `doc/verification.rst`. Software sees the registers through
`sw/vh_regs.h`.

## Features

| Feature | Checked by |
|---|---|
| Four credited mesh channels, REQ decode and the malformed-input filter on every inbound channel with per-class logging | `unit_ing`, `malformed_mix`, `rsp_unknown_opcode`, `no_credit_snp_rsp_dat` |
| Request arbiter: per-class tracker shares with a pool of at least one tracker, RetryAck and PCrdGrant in retry order with a per-requester overflow count that never stalls the REQ path, aging across four QoS classes, grant reclaim, late grants, prefetch decline | `unit_arb`, `retry40`, `retry_qos0_4`, `retry_mixed_extreme`, `prefetch` |
| 64 trackers with an address CAM, per-line wait chains that keep completion order per line, pinned ways, timeouts that close missing data poisoned, and the directory pipeline with its set interlock and replays | `unit_trk`, `atomic_then_mixed`, `malformed_mix_qos0`, `missing_write_data`, `missing_snoop_data_fwd`, `missing_atomic_operand`, `fill_full_set`, `mem_timeout_reuse` |
| Every opcode of the specification, with forwarding, WriteBack-pending and pass-dirty rules | directed tests, `random_sets*` |
| Snoop filter, 1,024 sets x 16 ways, SECDED with the tag word kept twice, pseudo-LRU preferring few sharers, 8-entry back-invalidation buffer with a timeout and its own reinstall pass | `unit_sf`, `bi_victim_req`, `bi_lost_response`, `missing_snoop_data_bi`, `sf_tag_double_error`, `random_sets4` |
| LLC tags with SECDED and RRIP; LLC data in four one-port banks with SECDED per 64-bit chunk | `unit_llt`, `unit_lld`, `rs_llc_hit` |
| AXI4 master with 48 read slots and a 32-line write queue, read-after-write and write-after-write holds, memory-to-requester streaming, AXI errors to poison, B-error restore with one dirty owner | `unit_mem`, `axi_rerr`, `axi_berr_victim`, `axi_berr_held_read` |
| Line buffers with byte strobes and poison merging, close of missing data, stray and stale beats dropped, completion generator | `unit_dbuf`, `io_partial_write_miss_poison`, `extra_beats` |
| Far atomics (add, swap, CAS, signed and unsigned min and max, 32 and 64 bits) in an ALU that starts one operation per cycle, and 40 exclusive monitors | `unit_amo`, `unit_excl`, `atomic_modified`, `atomic_distinct`, `excl_pair` |
| Snoop engine with fan-out to 32 cores | `unit_snp`, `ru_31_sharers` |
| RAS: per-class counters, first error, 8-entry log, interrupt, scrubber for the SF, the LLC tags and the LLC data | `unit_regs`, `unit_llt`, `unit_lld`, `registers`, `malformed_mix` |
| APB4 registers and performance counters | `unit_regs`, `registers` |

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Unloaded LLC-hit read, REQ flit in to first DAT flit out | 13 cycles, also with the scrubber at its fastest interval | at most 14 | `make test` (`lat_llc_hit`, `lat_llc_hit_scrub`) |
| 32 cores, LLC-hit reads at uniform random addresses, 20,000 cycles | 0.500 lines per cycle, also with the scrubber at its fastest interval | at least 0.45 | `make test` (`bw_llc_hit`, `bw_llc_hit_scrub`) |
| 32 cores doing atomics on one line, worst request, 1 / 2 / 4 outstanding per core | 714 / 1,407 / 2,815 cycles | at most 3,000 | `make test` (`atomic_contention_1`, `_2`, `_4`) |
| Atomics from many cores to distinct lines in the LLC | 0.199 operations per cycle | none stated | `make test` (`atomic_distinct`) |
| Two agents injecting one malformed message per 100 | every injection logged in its class, all 64 trackers free at drain | as stated | `make test` (`malformed_mix`) |
| Mutants | 30 of 30 killed, none waived | 30 of 30, at most two waived | `make mutants` |
| Protocol models | message model 6,120,584 states in 164 s, pipeline model 1,923,988 states in 39 s, on 2 threads, no error | no error | `make model JOBS=2` |
| Full-size slice, ASAP7 cells | 605,952, of them 58,691 flip-flops and 773 macros | none stated | `make synth` |
| Full-size slice, area | 722,709 um2, of it 648,121 um2 in macros | none stated | `make synth` |
| Worst setup slack at the slow corner, 2,500 ps clock, before placement | -60,212 ps, and -3,176 ps on the worst path that does not start at the reset synchronizer | 0 ps or more | `make synth` |
| `.ci/run` wall time, 6 CPUs / 2 CPUs | 9 min 7 s / 19 min 42 s | about ten minutes | `.ci/run` under `taskset -c 2-7` / `taskset -c 0,1`, empty HOME, fresh clone |

The synthesis figures are taken before placement, where nets are not buffered (see
Synthesis), so the slack figure says more about fan-out than about logic depth. They were
measured on the design before the last two timing changes (the LLC data bank port register
and the early back-invalidation compare), which the per-unit runs in the known issues cover.
The known issues list the paths. The two CI times were taken while other builds ran on the
machine, and the 2-CPU run was made on the tree before the last LLC data, SF and reference
monitor changes, which add no build or test steps.

## Build and test

The tools are Verilator 5, slang, Yosys with read_slang, Verible and rumur, and the
OpenROAD flow with ASAP7 for `make synth`.

| Command | What it does |
|---|---|
| `make test` | builds and runs every unit test and every top-level test from random initial state, and prints `N passed, N failed`; tests in `dv/tests/known_issues.txt` are reported but do not fail the run |
| `make lint` | Verilator `-Wall` and slang on the full-size build and on the reduced build (`SET_W=6`), slang with the checkers, and the Verible format check |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make mutants` | runs the mutant table `dv/mutants/table.tsv` (deliberate test bugs, each applied to a copy) for rows whose test passes |
| `make model` | the two protocol models under rumur (outside CI) |
| `make synth` | ASAP7 synthesis of the full-size slice and its timing report (outside CI); `UNIT=vh_snp` synthesizes one unit as top |
| `python3 syn/table.py` | tabulates cells, flip-flops, logic and macro area, worst setup slack and worst paths of every `make synth` run under `build/syn` |
| `make pnr` | layout unit by unit at `SET_W=6` (outside CI); `UNIT=vh_snp` lays out one unit |
| `.ci/run` | installs what it needs, then lint, elab, test and mutants |

One top-level test runs as `build/test/tb_top/Vtb_top +test=<name> +seed=<n>` after
`make test` has built it; `+trace` prints every flit.

`make test` and `make mutants` use as many jobs as `nproc` reports (`JOBS=4` overrides
it). The top-level testbench is built first, with every job, because it is the longest
build, and the unit testbenches are built beside it. The C++ is compiled through ccache
into `build/ccache` at `-O1`, in small files that are compiled one by one. Because of
the cache, a mutant build recompiles only the files that its changed line reaches, which
is usually one. A test that runs into the time limit of `scripts/run_tests.py` is
reported as timed out, and a mutant whose test times out is not counted as killed.

### Synthesis

`make synth` runs the OpenROAD flow for ASAP7 with `syn/config.mk` and
`syn/constraint.sdc`. Every array over 4,096 bits is built from the fakeram and
fakeregfile macros, and each unit is mapped on its own with the ABC area script. The
timing report in `build/syn/<unit>_10/reports/asap7/<unit>/base/synth_timing.rpt` is
taken at the slow corner against the 2,500 ps clock, before placement, so clock and
reset nets are ideal and nets are not yet buffered. A flop that drives a few hundred
loads therefore shows a delay of a nanosecond or more, which placement will mostly
remove.

With `UNIT=<module>` the unit is the top, and every one of its ports gets the same
input or output delay as the ports of the slice (a quarter of the period). Each unit
may thus use three quarters of the period for its half of a path to another unit, and
two halves that both do so fail together although each unit meets timing alone. Such
paths are seen only in the whole slice.

### Layout

The slice is laid out unit by unit, each unit with the configuration and constraints
of `make synth`, at the reduced set count `SET_W=6` (64 sets in the SF, LLC tags and
LLC data, every other figure unchanged). `make pnr` runs the units in turn and stops at
the first that fails `syn/signoff.tcl`.

One layout of the whole slice does not fit here, even at the reduced size. The set count
shrinks the arrays but hardly the logic around them, and the logic alone is several
hundred thousand cells, against about 40,000 cells that the flow can place and route on
this machine in reasonable time. Nine of the fifteen units are below that size in `make
synth UNIT=...`. The other six (vh_trk, vh_lld, vh_snp, vh_sf, vh_mem and vh_dbuf, from
about 127,000 down to 49,000 cells) will take the longest. The reduced set count is
still used per unit because it cuts the number of macros in vh_sf, vh_llt and vh_lld,
which keeps macro placement tractable. vh_home holds no registers of its own, only
wiring and the reset gating of a few valid and credit outputs, so the units cover all of
its sequential logic. The assembly of the laid-out units is not built.

## Known issues

Each line names a failing test, a missed target, a feature not yet built or a weakness
found by review, with its reason.

- The data part of a scrub pass reads only in cycles that no demand read of the LLC data
  takes, so with LLC-hit reads near the egress limit (as in `bw_llc_hit_scrub`) it makes
  little progress and the walk waits until the traffic eases.
- Timing at 400 MHz is not met. In the full-size slice (`make synth`) the worst path runs
  from the reset synchronizer through the reset gating of the port handshakes, with a
  fan-out of about 19,000 that placement has not yet buffered. The worst other path
  (-3,176 ps) starts at the P1 set address in `vh_trk_p0`, which drives the read address of
  every SF and LLC tag macro, and ends in the P0 choice. Per unit (`make synth UNIT=...`):
  vh_lld went from -2,823 ps to +701 ps with a registered bank port, vh_sf from -745 ps to
  +228 ps with the row written from registers a cycle after P4 (its worst path is now the
  write set register driving the address pins of all 264 macros), and vh_trk stays at
  -988 ps (from `ent_live` through the P0 choice to `trk_ras_p0_gnt`). One attempt at a
  registered P0 pick made vh_trk worse (-1,316 ps) and was not kept. vh_dbuf (+327 ps, 59,641 cells, 6,292 flip-flops)
  and vh_amo (+635 ps, 11,456 cells, 1,548 flip-flops) meet 2,500 ps with this round's
  changes. The other units met 2,500 ps when they were last synthesized on their own, before
  this round's changes to vh_arb, vh_cmp, vh_mem, vh_snp and vh_ing, which have not been
  synthesized again.
- `make pnr` has not been run since it was changed to lay out unit by unit (see Layout),
  so no unit has a layout yet.
- The slice is far larger than its arrays need: about 636,000 ASAP7 cells of logic
  around 770 macros (`make synth`). The largest are the tracker entries (vh_trk, about
  127,000 cells in `make synth UNIT=vh_trk`), the row multiplexers of the LLC data macros
  inside `vh_ram_1p`, vh_snp, vh_sf and vh_mem. Per-entry fields that are read at a known
  stage are still in flip-flops in vh_trk, vh_snp and vh_cmp. The arbiter grew to keep its
  exact retry order (about 22,000 generic gates against 19,000 before), and the line
  buffers grew with the close and the write-time stale check.
- A partial write whose memory fill the tracker timeout closes still writes nothing. The line
  buffer holds the missing beats poisoned, as the specification asks, but the final pass of
  the tracker skips the write when its fill timed out (`vh_dir_dec`).
- When a snoop and its data time out together, the line is written poisoned even if the
  snoop engine later reports that no data was promised home.
- If a B-error restore pass is replayed and a read granted UC reaches the failed write in
  that gap, the core keeps a clean UC grant while the LLC holds the line dirty.
- A CompAck is matched to its tracker by htid only, so one from a core other than the
  requester is taken as the requester's, and WrData is not checked against the writer's
  node, because the buffer arms carry no node. A SnpResp whose resp field holds an undefined
  state (5 to 7) is taken as a state other than I.
- In the line buffers, ALU writes wait while a memory return is queued, and of several stale
  beats dropped while strays arrive every cycle only the first is logged (all are counted).
- With `QOS_AGING` at 0 the highest class always wins, so a lower class can wait without
  bound, and with the shares adding up to 63 or more every share-0 class is served through
  one pool tracker (as specified, but slow: `retry_mixed_extreme` measures 34,299 cycles for
  the worst such read).
- The reference monitor does not know the tracker timeout, so a test that withholds a
  CompAck closes that request in the monitor itself, and the time the slice holds the line
  for the missing CompAck is not checked.
- Coverage and formal proofs are not in CI yet.
- `vh_trk_seq`, `vh_trk`, `vh_dir_dec`, `vh_mem` and `vh_sf` are past the 600-line size at
  which a module should be split (`vh_mem` and `vh_sf` mostly through their port lists), and
  `vh_dir_dec` and the tracker ports still use short names such as `u_w_rd` and `ns_sh`.
- The completion bound in the specification keeps a 512-cycle internal term that has not
  been recomputed for the design as built, and the 20-cycle atomic chain step in the
  architecture measures 21 cycles on one seed.
- The message model loses one back-invalidation snoop per run, only while no request is in
  flight, and sends one request at a time after it, so that it finishes in five minutes on
  2 threads. Requests racing a lost snoop and its reinstall are not checked.
- `bi_timeout_dirty_home` fails: after a back-invalidation timeout with dirty data home, a
  ReadUnique from another core takes UD from the LLC without snooping the core that never
  answered, which still holds the line SC.
