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
| Protocol models | message model 3,384,548 states, pipeline model 940,180 states, no error | no error | `make model` |
| Full-size slice, ASAP7 cells | 630,094, of them 64,038 flip-flops and 773 macros | none stated | `make synth`, `python3 syn/table.py` |
| Full-size slice, area | 726,370 um2, of it 648,121 um2 in macros | none stated | `make synth`, `python3 syn/table.py` |
| Worst setup slack at the slow corner, 2,500 ps clock, before placement | -60,653 ps on the reset gating of the ports, -3,004 ps on the worst other path | 0 ps or more | `make synth` |
| Unit layouts at `SET_W=6`, worst slack after routing at either corner | vh_regs: setup +956 ps, hold +7 ps; vh_excl: setup +869 ps, hold +18 ps; no router DRC violation (the other units not laid out) | 0 ps or more | `make pnr UNIT=vh_regs`, `make pnr UNIT=vh_excl` |
| `.ci/run` wall time, 6 CPUs / 2 CPUs | 9 min 7 s / 19 min 42 s | about ten minutes | `.ci/run` under `taskset -c 2-7` / `taskset -c 0,1`, empty HOME, fresh clone |

The synthesis figures are taken before placement, where nets are not buffered (see
Synthesis). They were measured on the design as it stood before the port enables replaced
the reset gating, so the -60,653 ps is the delay of the unbuffered reset net of about
19,000 loads and not a logic path. The enables take that net off every data path, and the
-3,004 ps path in the tracker is the one to read, but the full slice has not been
synthesized again since. The known issues list the paths. The two CI times were taken
while other builds ran on the machine, and the 2-CPU run was made on the tree before the
last LLC data, SF and reference monitor changes, which add no build or test steps.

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

The synchronized reset drives only asynchronous reset pins. The port handshakes that must
be low in reset (link credits, mesh and AXI valids, AXI readies and PREADY) are gated in
vh_home by four enable flops, one per port group (mesh in, mesh out, AXI, APB). The reset
clears them, and they rise one cycle after its release, while every unit output still has
its reset value. Before placement the reset net is one ideal net, so `syn/timing.tcl` does
not time the asynchronous pins. Placement buffers the net like any other, and OpenSTA
checks recovery and removal on it by default, but only in the assembled slice, where it
starts at the synchronizer. In a unit layout `rst_n` is a port, which the SDC does not time.
A one-off OpenSTA run on the vh_regs layout, with `rst_n` given the input delays of the data
ports, shows what the check finds. Recovery met with 1,477 ps to spare through four buffers
that placement put on the net, and removal failed by 101 ps against the 20 ps minimum input
delay, which the flow repairs for hold on data pins but not for removal.

The full slice at the start of this round splits as follows by the instances under
vh_home (`python3 syn/table.py --units`). The vh_home row holds what the flow flattened
into the top, which is vh_egr, the reset synchronizer and the logic of vh_trk outside its
submodules.

| Instance | Cells | Flops | Area (um2) | Macros | Macro area (um2) |
|---|---|---|---|---|---|
| u_trk | 128,145 | 13,927 | 15,707 | 0 | 0 |
| u_lld | 121,842 | 7,834 | 13,953 | 384 | 528,000 |
| u_sf | 85,826 | 3,404 | 9,782 | 264 | 72,600 |
| u_mem | 57,039 | 6,915 | 7,419 | 7 | 1,697 |
| u_dbuf | 54,300 | 6,134 | 7,069 | 27 | 7,288 |
| u_snp | 48,207 | 6,049 | 5,979 | 1 | 275 |
| u_arb | 32,301 | 5,624 | 4,582 | 0 | 0 |
| u_cmp | 24,828 | 4,966 | 3,672 | 0 | 0 |
| u_llt | 20,872 | 1,235 | 2,549 | 88 | 24,200 |
| u_ras | 19,272 | 2,044 | 2,458 | 0 | 0 |
| u_excl | 12,285 | 1,572 | 1,602 | 0 | 0 |
| u_amo | 11,417 | 1,548 | 1,521 | 2 | 459 |
| u_ing | 6,603 | 1,319 | 964 | 0 | 0 |
| u_regs | 4,115 | 519 | 534 | 0 | 0 |
| vh_home | 2,269 | 948 | 463 | 0 | 0 |

These units were synthesized on their own after this round's changes to them (`make
synth UNIT=...`). Every one meets the 2,500 ps clock.

| Unit | Cells | Flops | Area (um2) | Macros | Worst slack (ps) | Worst path |
|---|---|---|---|---|---|---|
| vh_snp | 46,858 | 6,047 | 5,884 | 1 | +884 | `slot_live` to `slot_to_send` |
| vh_excl | 12,564 | 1,572 | 1,623 | 0 | +1,041 | `dir_p4_excl_set_rq` to `excl_p3_ok` |
| vh_regs | 4,128 | 519 | 541 | 0 | +1,120 | `apb_penable` to `reg_ras_valid` |
| vh_egr | 1,637 | 479 | 276 | 0 | +1,646 | `cmp_egr_dat_valid` to the DAT credit counter |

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
which keeps macro placement tractable. vh_home itself holds only wiring, the reset
synchronizer and the four port enables, so the units cover nearly all of the sequential
logic. The assembly of the laid-out units is not built.

Each layout below was made with `make pnr UNIT=<unit>` and passed `syn/signoff.tcl` (every
net routed, no router DRC violation, no negative setup or hold slack at either corner
after routing, with extracted parasitics). The cells exclude fill and tap cells, and the
run time was taken while other jobs shared the machine.

| Unit | Cells | Cell area (um2) | Core area (um2) | Setup slack (ps) | Hold slack (ps) | Router DRC | Run time |
|---|---|---|---|---|---|---|---|
| vh_regs | 5,056 | 613 | 1,338 | +956 | +7 | 0 | 56 min |
| vh_excl | 12,756 | 1,706 | 4,036 | +869 | +18 | 0 | 74 min |

The vh_regs layout was made from vh_regs as it stood before PREADY lost its reset gate and
its counters were renamed.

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
  the tracker skips the write when its fill timed out (`vh_dir_req`).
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
- `vh_trk_seq`, `vh_trk`, `vh_dir_req`, `vh_mem` and `vh_sf` are past the 600-line size at
  which a module should be split. Most of it is port lists and instance connections: 388 of
  the 911 lines of `vh_trk_seq`, 554 of the 910 lines of `vh_trk` and 92 of the 682 lines of
  `vh_dir_req` (`vh_mem` and `vh_sf` mostly through their port lists).
- The completion bound in the specification keeps a 512-cycle internal term that has not
  been recomputed for the design as built, and the 20-cycle atomic chain step in the
  architecture measures 21 cycles on one seed.
- The message model loses one back-invalidation snoop per run, only while no request is in
  flight, and sends one request at a time after it, so that it finishes in five minutes on
  2 threads. Requests racing a lost snoop and its reinstall are not checked.
- `bi_timeout_dirty_home` fails: after a back-invalidation timeout with dirty data home, a
  ReadUnique from another core takes UD from the LLC without snooping the core that never
  answered, which still holds the line SC.
