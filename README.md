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
| Four credited mesh channels, REQ decode and the malformed-request filter with per-class logging | `unit_ing`, `malformed_mix` |
| Request arbiter: per-class tracker shares, RetryAck and PCrdGrant in decline order, aging across four QoS classes, grant reclaim, late grants, prefetch decline | `unit_arb`, `retry40`, `prefetch` |
| 64 trackers with an address CAM, per-line wait chains, pinned ways, timeouts, and the directory pipeline with its set interlock and replays | `unit_trk`, `fill_full_set`, `bi_victim_req`, `mem_timeout_reuse` |
| Every opcode of the specification, with forwarding, WriteBack-pending and pass-dirty rules | directed tests, `random_sets*` |
| Snoop filter, 1,024 sets x 16 ways, SECDED with the tag word kept twice, pseudo-LRU preferring few sharers, 8-entry back-invalidation buffer with a timeout | `unit_sf`, `bi_victim_req`, `random_sets4` |
| LLC tags with SECDED and RRIP; LLC data in four one-port banks with SECDED per 64-bit chunk | `unit_llt`, `unit_lld`, `rs_llc_hit` |
| AXI4 master with 48 read slots and a 32-line write queue, read-after-write and write-after-write holds, memory-to-requester streaming, AXI errors to poison, B-error restore | `unit_mem`, `axi_rerr`, `axi_berr_victim` |
| Line buffers with byte strobes and poison merging, completion generator | `unit_dbuf`, `io_partial_write_miss_poison` |
| Far atomics (add, swap, CAS, signed and unsigned min and max, 32 and 64 bits) and 40 exclusive monitors | `unit_amo`, `unit_excl`, `atomic_modified`, `excl_pair` |
| Snoop engine with fan-out to 32 cores | `unit_snp`, `ru_31_sharers` |
| RAS: per-class counters, first error, 8-entry log, interrupt, scrubber for the SF and LLC tags | `unit_regs`, `registers`, `malformed_mix` |
| APB4 registers and performance counters | `unit_regs`, `registers` |

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Unloaded LLC-hit read, REQ flit in to first DAT flit out | 12 cycles | at most 14 | `make test` (`lat_llc_hit`) |
| 32 cores, LLC-hit reads at uniform random addresses, 20,000 cycles | 0.500 lines per cycle | at least 0.45 | `make test` (`bw_llc_hit`) |
| 32 cores doing atomics on one line, worst request, 1 / 2 / 4 outstanding per core | 684 / 1,343 / 2,687 cycles | at most 3,000 | `make test` (`atomic_contention_1`, `_2`, `_4`) |
| Two agents injecting one malformed message per 100 | every injection logged in its class, all 64 trackers free at drain | as stated | `make test` (`malformed_mix`) |
| Mutants | 20 of 30 killed | 30 of 30, at most two waived | `make mutants` |
| Protocol models | message model 3,384,548 states, pipeline model 940,180 states, no error | no error | `make model` |

The 400 MHz timing on ASAP7 has not been measured yet (see the known issues).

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

- `malformed_mix_qos0` fails. A ReadNoSnp accepted after an atomic to the same line can
  get its CompData before the atomic's, because a tracker hands its line to the next one
  once the completion generator has taken its CompData. With every node in QoS class 0,
  credited resends can also wait behind a full class retry queue (128 entries) until
  their grants are reclaimed.
- `missing_write_data` fails. When a writeback's or I/O write's WrData never comes, the
  tracker timeout closes the transaction but the line is not written with the missing
  chunks poisoned, so a later read returns the old data without poison.
- Back-invalidation snoop data that never comes is closed through `sf_dbuf_close_valid`,
  but the line buffers do not take the close yet (the wires end in `vh_home`), so such an
  entry waits for a done report that never comes and stays busy.
- Ten of the 30 mutants in `dv/mutants/table.tsv` survive their unit test (`make
  mutants`: 20 killed). They are marked `known` in the table's status column, and none
  has been given a new check or proved equivalent yet. Most change a reset value or an
  idle-cycle default; one (M27) drops the snoop-data arm in the decision table and
  survives `unit_trk`, whose line-buffer stand-in does not check arming.
- Timing at 400 MHz has not been measured: `make synth` maps every array to ASAP7 macros
  and synthesizes the full-size design, but no run has yet finished with a timing report.
  A Yosys count from a run that stopped on a since-fixed error gave 634,998 cells and
  713,802 um2, most of it macros.
- `make pnr` has not been run since it was changed to lay out unit by unit (see Layout),
  so no unit has a layout yet.
- LLC data scrubbing is not built; the scrubber walks the SF and LLC tag sets only.
- After a B error, a read held behind the failed write is answered UD with poisoned data
  while the line is also put back into the LLC dirty and poisoned, so for a short time two
  places hold the line dirty (both copies poisoned).
- Shares in `QOS_SHARE` that add up to more than 64 leave no shared trackers, and a class
  with share 0 then never gets one.
- An inbound RSP flit with an opcode other than SnpResp and CompAck is dropped without a
  log entry.
- The atomic ALU runs one operation at a time (about 7 cycles each).
- Planned top-level tests not written yet: `victim_then_io_write`,
  `grant_reclaim_no_credit`, `sf_tag_double_error`, `bi_lost_response`,
  `wb_cross_back_invalidation`, `poison_bit_upset`, and flits without credit on the SNP,
  RSP and DAT channels.
- Coverage, formal proofs and the full mutant run are not in CI yet. `.ci/run` took 25
  minutes on two CPUs (`taskset -c 0,1 .ci/run` while other builds loaded the machine):
  19 minutes for `make test`, with `make lint` and `make elab` running beside it, and 6
  minutes for `make mutants`. It has not been timed on 8 cores of an idle machine, where
  the aim is ten minutes.
- `vh_trk_seq`, `vh_trk`, `vh_sf` and `vh_dbuf` are past the 600-line size at which a
  module should be split.
- The completion bound in the specification keeps a 512-cycle internal term that has not
  been recomputed for the design as built.
- The message model ran in 152 s on 8 cores and may pass five minutes on a 2-core machine.
