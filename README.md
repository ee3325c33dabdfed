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
| Four credited mesh channels, REQ decode and the malformed-input filter on every inbound channel with per-class logging | `unit_ing`, `malformed_mix`, `rsp_unknown_opcode`, `no_credit_snp_rsp_dat`, `snpresp_bad_state`, `compack_wrong_node` |
| Request arbiter: per-class tracker shares with a pool of at least one tracker, RetryAck and PCrdGrant in retry order with a per-requester overflow count that never stalls the REQ path, aging across four QoS classes, grant reclaim, late grants, prefetch decline | `unit_arb`, `retry40`, `retry_qos0_4`, `retry_mixed_extreme`, `qos_aging_zero`, `prefetch` |
| 64 trackers with an address CAM, per-line wait chains that keep completion order per line, pinned ways, timeouts that close missing data poisoned, and the directory pipeline with its set interlock and replays | `unit_trk`, `atomic_then_mixed`, `malformed_mix_qos0`, `missing_write_data`, `missing_snoop_data_fwd`, `missing_atomic_operand`, `fill_full_set`, `mem_timeout_reuse` |
| Every opcode of the specification, with forwarding, WriteBack-pending and pass-dirty rules | directed tests, `random_sets*` |
| Snoop filter, 1,024 sets x 16 ways, SECDED with the tag word kept twice, pseudo-LRU preferring few sharers, 8-entry back-invalidation buffer with a timeout and its own reinstall pass, which names as owner only a silent owner of the evicted line, lists the silent cores as sharers when dirty data came home or the LLC holds the line dirty, and takes home SnpData whose SnpResp never counted | `unit_sf`, `bi_victim_req`, `bi_lost_response`, `bi_timeout_multi`, `bi_timeout_dirty_home`, `bi_timeout_dirty_owner`, `bi_dropped_resp_data`, `missing_snoop_data_bi`, `sf_tag_double_error`, `random_sets4` |
| LLC tags with SECDED and RRIP; LLC data in four one-port banks with SECDED per 64-bit chunk | `unit_llt`, `unit_lld`, `rs_llc_hit` |
| AXI4 master with 48 read slots and a 32-line write queue, read-after-write and write-after-write holds, memory-to-requester streaming, AXI errors to poison, B-error restore with one dirty owner | `unit_mem`, `axi_rerr`, `axi_berr_victim`, `axi_berr_held_read` |
| Line buffers with byte strobes and poison merging, close of missing data, stray and stale beats dropped (data from a node other than the expected sender included), completion generator | `unit_dbuf`, `io_partial_write_miss_poison`, `extra_beats`, `dat_wrong_node` |
| Far atomics (add, swap, CAS, signed and unsigned min and max, 32 and 64 bits) in an ALU that starts one operation per cycle, and 40 exclusive monitors | `unit_amo`, `unit_excl`, `atomic_modified`, `atomic_distinct`, `excl_pair` |
| Snoop engine with fan-out to 32 cores | `unit_snp`, `ru_31_sharers` |
| RAS: per-class counters, first error, 8-entry log, interrupt, scrubber for the SF, the LLC tags and the LLC data | `unit_regs`, `unit_llt`, `unit_lld`, `registers`, `malformed_mix`, `scrub_errors`, `scrub_demand_race`, `lld_dirty_ue_read`, `lld_clean_ue_once`, `write_queue_ecc`, `line_buffer_ue` |
| APB4 registers and performance counters | `unit_regs`, `registers` |

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Unloaded LLC-hit read, REQ flit in to first DAT flit out | 13 cycles, also with the scrubber at its fastest interval | at most 14 | `make test` (`lat_llc_hit`, `lat_llc_hit_scrub`) |
| 32 cores, LLC-hit reads at uniform random addresses, 20,000 cycles, with the scrubber until a full walk ends | 0.500 lines per cycle; 0.471 with the scrubber at its fastest interval, whose walk of the slice then ends after 70,941 cycles (bound 249,856) | at least 0.45 | `make test` (`bw_llc_hit`, `bw_llc_hit_scrub`) |
| 32 cores doing atomics on one line, worst request, 1 / 2 / 4 outstanding per core | 745 / 1,471 / 2,943 cycles | at most 3,000 | `make test` (`atomic_contention_1`, `_2`, `_4`) |
| Atomics from many cores to distinct lines in the LLC | 0.199 operations per cycle | none stated | `make test` (`atomic_distinct`) |
| Two agents injecting one malformed message per 100 | every injection logged in its class, all 64 trackers free at drain | as stated | `make test` (`malformed_mix`) |
| RTL line and branch coverage, unit and top-level tests merged | 99.5% of lines, 98.9% of branches, 88 of 88 cover points of the test plan, 4 exclusions | 90%, every cover point | `make coverage` after `make test` |
| Formal proofs | 80 property rows proved, those of the tracker CAM bounded at depth 10 | all proved | `make formal` |
| Mutants | 30 of 30 killed, none waived | 30 of 30, at most two waived | `make mutants` |
| Protocol models | message model 6,212,105 states in 295 s, pipeline model 1,923,988 states in 67 s, no error, with the machine loaded by other builds | no error, five minutes on 2 cores | `make model JOBS=2` |
| Full-size slice, ASAP7 cells | 671,625, of them 67,943 flip-flops and 773 macros | none stated | `make synth`, `python3 syn/table.py` |
| Full-size slice, area | 731,541 um2, of it 648,121 um2 in macros | none stated | `make synth`, `python3 syn/table.py` |
| Worst setup slack at the slow corner, 2,500 ps clock, before placement | -1,981 ps, 2,566 of 177,040 endpoints failing; every one of the 40 worst paths starts at the P1 set address register with its 362 unbuffered loads | 0 ps or more | `make synth` |
| Worst setup slack of each unit synthesized as top | from +49.9 ps (vh_trk) to +1,646 ps (vh_egr), no unit negative (see Synthesis) | 0 ps or more | `make synth UNIT=<unit>` |
| Unit layouts at `SET_W=6`, worst slack after routing at either corner | vh_regs: setup +956 ps, hold +7 ps; vh_excl: setup +869 ps, hold +18 ps; no router DRC violation (the other units not laid out) | 0 ps or more | `make pnr UNIT=vh_regs`, `make pnr UNIT=vh_excl` |
| `.ci/run` wall time, 6 CPUs / 2 CPUs | 16 min 14 s / 26 min 46 s, with formal and coverage in the run | about half an hour | `.ci/run` under `taskset -c 2-7` / `taskset -c 0,1`, empty HOME, fresh clone |

The synthesis figures are taken before placement, where nets are not buffered (see
Synthesis), so a flop with a few hundred loads shows a delay that placement will mostly
remove. The full-size run was made on the design before the tracker's timers and field
store moved into modules of their own and before the named port widths. The widths change
no logic, and the move adds about 7,000 cells to vh_trk in its own run (`make synth
UNIT=vh_trk`). The known issues list the paths. The CI times were taken while other builds
ran on the machine (a full `make synth` and the other CI run).

## Build and test

The tools are Verilator 5, slang, Yosys with read_slang, SymbiYosys with bitwuzla, Verible
and rumur, and the OpenROAD flow with ASAP7 for `make synth`. Every testbench is built
with line and user coverage, and each test writes its own coverage file for `make coverage`.

| Command | What it does |
|---|---|
| `make test` | builds and runs every unit test and every top-level test from random initial state, and prints `N passed, N failed`; tests in `dv/tests/known_issues.txt` are reported but do not fail the run |
| `make lint` | Verilator `-Wall` and slang on the full-size build and on the reduced build (`SET_W=6`), Verilator and slang with the checkers under `default_nettype none`, and the Verible format check |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make mutants` | runs the mutant table `dv/mutants/table.tsv` (deliberate test bugs, each applied to a copy) for rows whose test passes |
| `make model` | the two protocol models under rumur (outside CI) |
| `make synth` | ASAP7 synthesis of the full-size slice and its timing report (outside CI); `UNIT=vh_snp` synthesizes one unit as top |
| `python3 syn/table.py` | tabulates cells, flip-flops, logic and macro area, worst setup slack and worst paths of every `make synth` run under `build/syn` |
| `make pnr` | layout unit by unit at `SET_W=6` (outside CI); `UNIT=vh_snp` lays out one unit |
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

The full slice splits as follows by the instances under
vh_home (`python3 syn/table.py --units`). The vh_home row holds what the flow flattened
into the top, which is vh_egr, the reset synchronizer and the logic of vh_trk outside its
submodules.

| Instance | Cells | Flops | Area (um2) | Macros | Macro area (um2) |
|---|---|---|---|---|---|
| u_trk | 154,272 | 13,971 | 18,410 | 0 | 0 |
| u_lld | 126,969 | 8,249 | 14,547 | 384 | 528,000 |
| u_sf | 86,387 | 6,165 | 10,558 | 264 | 72,600 |
| u_dbuf | 57,631 | 6,260 | 7,492 | 27 | 7,288 |
| u_mem | 57,573 | 6,915 | 7,453 | 7 | 1,697 |
| u_snp | 48,052 | 6,047 | 5,958 | 1 | 275 |
| u_arb | 36,035 | 5,624 | 4,758 | 0 | 0 |
| u_cmp | 24,816 | 4,966 | 3,677 | 0 | 0 |
| u_llt | 24,189 | 1,742 | 3,012 | 88 | 24,200 |
| u_ras | 18,838 | 2,063 | 2,440 | 0 | 0 |
| u_excl | 12,104 | 1,572 | 1,590 | 0 | 0 |
| u_amo | 11,656 | 1,548 | 1,540 | 2 | 459 |
| u_ing | 6,538 | 1,321 | 965 | 0 | 0 |
| u_regs | 4,127 | 519 | 539 | 0 | 0 |
| vh_home | 2,438 | 981 | 487 | 0 | 0 |

Every unit was also synthesized on its own as top (`make synth UNIT=<unit>`), after its
last change in logic, except vh_ing, whose check of the SnpResp state came after its run.
Renames and the named port widths came later and change no logic. Every unit meets the
2,500 ps clock on its own.

| Unit | Cells | Flops | Macros | Worst slack (ps) |
|---|---|---|---|---|
| vh_trk | 160,941 | 14,428 | 0 | +49.9 |
| vh_lld | 127,457 | 8,249 | 384 | +586 |
| vh_sf | 88,101 | 6,165 | 264 | +228 |
| vh_dbuf | 59,641 | 6,292 | 27 | +327 |
| vh_mem | 57,709 | 6,915 | 7 | +367 |
| vh_snp | 46,858 | 6,047 | 1 | +884 |
| vh_arb | 32,744 | 5,624 | 0 | +81 |
| vh_cmp | 24,850 | 4,966 | 0 | +832 |
| vh_llt | 24,337 | 1,742 | 88 | +446 |
| vh_ras | 18,856 | 2,063 | 0 | +1,282 |
| vh_excl | 12,564 | 1,572 | 0 | +1,041 |
| vh_amo | 11,456 | 1,548 | 2 | +635 |
| vh_ing | 6,466 | 1,321 | 0 | +858 |
| vh_regs | 4,128 | 519 | 0 | +1,120 |
| vh_egr | 1,637 | 479 | 0 | +1,646 |

### Layout

The slice is laid out unit by unit, each unit with the configuration and constraints
of `make synth`, at the reduced set count `SET_W=6` (64 sets in the SF, LLC tags and
LLC data, every other figure unchanged). `make pnr` runs the units in turn and stops at
the first that fails `syn/signoff.tcl`.

One layout of the whole slice does not fit here, even at the reduced size. The set count
shrinks the arrays but hardly the logic around them, and the logic alone is several
hundred thousand cells, against about 40,000 cells that the flow can place and route on
this machine in reasonable time. Nine of the fifteen units are below that size in `make
synth UNIT=...`. The other six (vh_trk, vh_lld, vh_sf, vh_dbuf, vh_mem and vh_snp, from
about 161,000 down to 47,000 cells) will take the longest. The reduced set count is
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

- Timing at 400 MHz is met by every unit on its own (`make synth UNIT=...`) but not in the
  full-size slice before placement (`make synth`, -1,981 ps, 2,566 failing endpoints). The
  40 worst paths all start at the P1 set address register in `vh_trk_p0`, which drives
  362 loads (the read address of every SF and LLC tag macro, the pin masks, the exclusive
  monitors and the SF forward compare) through one unbuffered net of about 2,900 ps, and
  end in the P2 pin masks, the monitors' P2 address and the SF forward flag. The interlock
  compare already has its own copy of the set. Copies of the register per consumer group,
  or the buffering that placement adds, are still to be shown. This was the second attempt
  on this path; it stood at -3,004 ps before. `vh_arb` meets timing on its own by only
  +81 ps.
- Only vh_regs and vh_excl have been laid out (see Layout). The other units have not been
  run through `make pnr`, and the assembly of the laid-out units is not built.
- Recovery and removal on the reset tree are timed only in the assembled slice, because a
  unit's `rst_n` port is a false path in `syn/constraint.sdc`. Timed like a data input, the
  reset of the vh_regs layout fails removal by 101 ps.
- The slice is far larger than its arrays need (see Synthesis). The largest parts are the
  tracker entries (vh_trk, about 161,000 cells on its own, which grew by about 24,000 cells
  with this design's P0 ports and by about 7,000 more when its timers and field store moved
  into modules of their own), the row multiplexers of the LLC data macros inside
  `vh_ram_1p`, the SF, vh_snp and vh_mem. Most of vh_snp is its two vectors per job
  (unanswered and sent, 4,608 flip-flops), which are written for up to three jobs and read
  for four in every cycle, so they cannot sit behind a one-read, one-write RAM. The arrays
  left in flip-flops in vh_cmp, vh_mem and vh_arb are compared in parallel or are below the
  4,096 bits from which `vh_ram_1r1w` uses a macro.
- The specification leaves open what an uncorrectable line-buffer or write-queue error
  becomes beyond poison, so `line_buffer_ue` checks only that bad data never arrives
  unpoisoned.
- In the line buffers, ALU writes wait while a memory return is queued, and of several
  stale beats dropped while strays arrive every cycle only the first is logged (all are
  counted). A memory beat dropped by the line buffers is logged `AXI_LATE` with address,
  RID and RRESP 0, and `vh_mem_rtn` drops the queued beats of a detached read without
  logging them.
- With the shares adding up to 63 or more every share-0 class is served through one pool
  tracker (as specified, but slow: `retry_mixed_extreme` measures 34,299 cycles for the
  worst such read).
- The reference monitor does not know the tracker timeout, so a test that withholds a
  CompAck or drops a SnpResp tells the monitor, and the time the slice holds the line is
  not checked.
- `vh_trk_seq` (911 lines), `vh_trk` (910), `vh_dir_req` (682) and `vh_mem` (661) are past
  the 600-line size at which a module should be split. Port lists and instance connections
  are 388 of the lines of `vh_trk_seq`, 554 of `vh_trk` and 92 of `vh_dir_req`. A few
  internal ports in vh_dbuf, vh_lld and vh_sf_way keep literal widths.
- The completion bound in the specification keeps a 512-cycle internal term that has not
  been recomputed for the design as built, and the 20-cycle atomic chain step in the
  architecture measures 21 cycles on one seed.
- The message model takes 295 s of its 300-second limit in `make model JOBS=2` while other
  builds load the machine (load average about 20 on 8 cores), and two runs under a heavier
  load were stopped at the limit.
- The message model loses snoops of one back-invalidation per run, only while no request is
  in flight, and sends one request at a time after the first loss, so that it finishes in
  five minutes on 2 threads. Requests racing a lost snoop and its reinstall are not checked.
- Only the tracker CAM proof is bounded (depth 10), and the class shares, pool and aging
  of `vh_arb` have no proof.
