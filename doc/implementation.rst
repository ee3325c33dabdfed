Vergennes-HN implementation
===========================

The slice is synthesized for ASAP7 with the OpenROAD flow against a 2,500 ps clock
(``make synth``, or ``make synth UNIT=<module>`` for one unit as top). The timing figures
here are taken from ``synth_timing.rpt`` at the slow corner before placement, where nets
are not yet buffered. A flop that drives a few hundred macro pins therefore shows a delay of
well over a nanosecond, and we treat such a net as an RTL problem rather than leave it to
placement. Cells exclude the macros, and area is split into logic and macro area.
``python3 syn/table.py`` tabulates the reports of every run under ``build/syn``, and
``--units`` splits a run by the instances under its top.

Flow and constraints
--------------------

``make synth`` runs the OpenROAD flow for ASAP7 with ``syn/config.mk`` and
``syn/constraint.sdc``. Each unit is mapped on its own with the ABC area script
(``SYNTH_HIERARCHICAL``), because ABC on the flat slice, or with the speed script, runs for
hours. The timing report ``build/syn/<unit>_10/reports/asap7/<unit>/base/synth_timing.rpt``
comes from ``syn/timing.tcl`` at the slow corner.

Every port other than the clock is registered on the other side of its link, and gets a
quarter of the period as its maximum input or output delay and 20 ps as its minimum. With
``UNIT=<module>`` a unit is the top and its ports get the same delays, so each unit may use
three quarters of the period for its half of a path to another unit. Two halves that both
do so fail together although each unit meets timing alone, and such paths show only in
the whole slice (see `ALU read request`_).

In a unit layout the register on the other side of a port sits on the same clock tree as
the unit's own flops, so the SDC times a unit's ports from the clock at one of its register
clock pins (``-reference_pin``). Timed from the ideal clock, every input that goes straight
into a flop would fail hold by the clock insertion delay at CTS (479 endpoints of
``vh_egr`` at about -103 ps in ``make pnr UNIT=vh_egr``, more than the flow buffers). The
slice's own ports are timed from the clock port.

The synchronizer in ``vh_home`` releases the reset, and its output drives only
asynchronous reset pins. The port handshakes that must be low in reset (link credits, mesh
and AXI valids, AXI readies and PREADY) are gated by four enable flops, one per port group,
which the reset clears and which rise one cycle after its release. The slice's ``rst_n``
port feeds the synchronizer and also clears the egress credit counters, so the constraints
time it as a synchronous input. A unit's ``rst_n`` port is the synchronizer's output and is
timed like the other inputs, so recovery and removal are checked on every reset pin of a
unit layout (``syn/signoff.tcl`` turns the checks on). Before placement the reset net is
one ideal net, so ``syn/timing.tcl`` times data pins only.

RAM macros
----------

Every array of more than 4,096 bits sits behind ``vh_ram_1p`` or ``vh_ram_1r1w`` and is
tiled from the ASAP7 fake macros in synthesis. The simulation models of the macros are in
``syn/models``, and the wrappers keep a behavioural branch that the testbenches use. The
wrapper chooses the macro shape from the array size.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Array
     - Macro
     - Macro rows x columns
   * - ``vh_ram_1p``
     - more than 2,048 rows (LLC data banks, 8,192 x 292)
     - ``fakeram7_2048x39``
     - 4 x 8 per bank
   * - ``vh_ram_1p``
     - up to 2,048 rows (LLC data banks at ``SET_W=6``, 512 x 292)
     - ``fakeram_256x128``
     - 2 x 3 per bank
   * - ``vh_ram_1r1w``
     - more than 64 rows (SF and LLC tag arrays, 1,024 rows)
     - ``fakeregfile_128x64``
     - 8 deep
   * - ``vh_ram_1r1w``
     - up to 64 rows
     - ``fakeregfile_64x64``
     - 1 deep

The two one-port shapes have the same area per bit (0.0420 um2 in both Liberty files, and
0.0424 and 0.0429 um2 from the LEF outlines), so the 2,048-row shape costs no macro area.
For an LLC data bank it needs 32 macros instead of 96, wastes 20 bits of each row instead
of 92, and needs a row multiplexer of 4 inputs instead of 32. The port registers
(``PORT_REG``) drive the macro pins, the macro returns its row a cycle later and the row
select is registered beside it, so an LLC data read takes two cycles. No ``vh_ram_1r1w``
array is stacked more than eight macros deep.

``make synth UNIT=vh_lld`` on commit a332dfd compares the two shapes for the LLC data
unit. Both meet the clock, and the worst path of each is the ``cmp_lld_book_ready`` input
to the ``lld_cmp_book_valid`` output.

.. list-table::
   :header-rows: 1

   * - ``make synth UNIT=vh_lld``
     - Cells
     - Flops
     - Logic area (um2)
     - Macros
     - Macro area (um2)
     - Worst slack (ps)
     - Failing endpoints
   * - 256-row macros
     - 127,457
     - 8,249
     - 14,521
     - 384
     - 539,320
     - +586
     - 0 of 61,900
   * - 2,048-row macros
     - 46,054
     - 4,513
     - 5,585
     - 128
     - 433,533
     - +610
     - 0 of 11,704

The larger macro saves 81,403 cells and 114,723 um2 (21%). Most of those cells are the
32-input row multiplexers, and half of the flops are the copies of the port registers that
each group of eight macro rows needs. With four rows per bank one set of port registers is
enough.

The testbenches run the behavioural branch of ``vh_ram_1p`` only. Its macro branch was
compared with the behavioural branch, with the ``syn/models`` macros, in a Verilator run of
200,000 random cycles (reads, writes and idle cycles, half of them to 16 fixed addresses)
after every address was written once, for 8,192 x 292, 512 x 292 and 4,096 x 100. The read
data matched in every cycle. That comparison has no make target, so CI does not repeat it.

P1 set copies
-------------

The P1 set (``dir_p1_sla``, bits below ``SET_W``) is the read address of every SF and LLC
tag macro. The seven low bits go to the address pins of 352 macros, so one flop per bit
would carry about 1.8 pF. ``vh_trk_p0`` therefore keeps one copy of the set per consumer
group. The copies load the same value, so every copy is written from an always block of its
own with the ``keep`` attribute, which the slang frontend puts on the flop cells and which
stops Yosys from merging them. ``make synth UNIT=vh_trk`` keeps all seven copies (70
flops). The set interlock compares against copies of its own (``lock_p1_set`` to
``lock_p4_set``). ``vh_llt`` and ``vh_excl`` take their copy through their ``dir_p1_sla``
port, with the upper bits from ``dir_p1_sla``.

.. list-table::
   :header-rows: 1

   * - Copy
     - Consumer
     - Macro address loads per bit
   * - ``dir_p1_set_sf_tag_a``
     - SF tag RAMs, copy A
     - 80
   * - ``dir_p1_set_sf_tag_b``
     - SF tag RAMs, copy B
     - 80
   * - ``dir_p1_set_sf_state``
     - SF state and pseudo-LRU RAMs
     - 104
   * - ``dir_p1_set_llt``
     - LLC tag and RRIP RAMs, P2 set of ``vh_llt``
     - 88
   * - ``dir_p1_set_sf_fwd``
     - SF forward compare against the P5 write
     - 0
   * - ``dir_p1_set_excl``
     - P2 address of the exclusive monitors
     - 0
   * - ``dir_p1_set_pin``
     - set compare of the 64 pin masks (``vh_trk_pin``)
     - 0
   * - ``dir_p1_sla``
     - P2 registers of ``vh_trk_p0``, ``vh_sf`` and ``vh_sf_bi``, the upper bits everywhere
     - 0

The largest copy loads 104 macro address pins, about 520 fF. In the full-size run of
commit a332dfd, which had a single ``dir_p1_sla``, each low bit drove 359 to 362 loads
(1,767 fF on bit 4), the flop output alone took 2,939 ps, and 2,532 of the 2,566 failing
endpoints started there. With the copies no failing path starts at the P1 set.

Tracker interlock
-----------------

The P0 choice runs from the unit inputs to ``issue_idx`` in one cycle, through the pool
arbiter and the index OR, and the SDC leaves it 1,250 ps inside ``vh_trk_p0``. A compare
of every entry set with the four lock sets in front of the arbiter takes about 300 ps of
that after placement, so the stage keeps the interlock state of every tracker in
registers instead.

An entry set changes only when its entry is allocated. We therefore compare every entry
set with the set of an op once, as the op enters P1 (``hit_p1``), and shift the result
along with the op (``hit_p2``, ``hit_p3``). ``ent_busy`` is loaded with the OR of the hits
that the ops will have in the next cycle, so only a register reaches the arbiter. An
entry allocated in a cycle takes its hits from the new line, which ``vh_trk`` gives on
``alloc_valid``, ``byp_idx`` and ``byp_sla`` for every allocation, not only for one that
may bypass. The compare with the P1 set ends in flops after the choice, where the path
has the rest of the period. Side passes and the bypass still compare their sets with
``lock_p1_set`` to ``lock_p4_set`` in the cycle, because their sets arrive with the
request.

The pool arbiter and the grant outputs (``issue_valid``, ``issue_idx``, ``byp_take`` and
the three side grants) sit in a module of their own, ``vh_trk_p0_choice``, which repeats
the few gates of the choice from the go terms of every source. ABC maps every module on
its own and sees neither the port delays nor the output paths as critical. With the
outputs taken from the choice in ``vh_trk_p0``, it hung ``issue_idx`` on the last of a
chain of five buffers behind the select of the atomic port, which also drives the op
fields and the pair order. The index of a pass through one of the two single-entry ports
is selected ahead of the pool index, so the pool index goes through one AND-OR to the
output.

The checker of ``vh_trk_p0`` asserts that a tracker set changes only in the cycle after
its allocation (``a_p0_set_alloc``) and that ``ent_busy`` equals the direct compare with
the four lock sets in every cycle (``a_p0_busy``).

.. list-table::
   :header-rows: 1

   * - Run (``SET_W=6``, WC)
     - Worst setup slack
     - Worst path
   * - Unit synthesis, compare in the cycle
     - +443.5 ps
     - ``ent_sla_flat[1965]`` to ``issue_idx[5]``
   * - Layout, compare in the cycle
     - -30.7 ps
     - ``ent_sla_flat[999]`` to ``issue_idx[0]``
   * - Unit synthesis, registered interlock, outputs from ``vh_trk_p0``
     - +540.1 ps
     - ``ras_p0_req_set[2]`` to ``issue_idx[5]``
   * - Unit synthesis, registered interlock, outputs from ``vh_trk_p0_choice``
     - +658.2 ps
     - ``sf_p0_req_sla[3]`` to ``issue_idx[0]``

ALU read request
----------------

``vh_amo`` keeps its line buffer read request in a register (``rq_valid``, ``rq_trk``,
``rq_beat``), because the read port of ``vh_dbuf_read`` compares, arbitrates and selects
the beat state from that request in the same cycle. The pick arbiter of ``vh_amo`` takes
about 1,450 ps to a combinational request, the read port about 1,280 ps more to its P1
registers, and each unit meets the clock on its own only because the SDC gives each of its
ports a quarter of the period. The full-size run of commit b4afb9d, with a combinational
request, failed on 33 endpoints from ``u_amo/op_pending`` into the read registers of
``u_dbuf.u_read`` (-230 ps on ``r1_wr``) and the read address of its macros (-49 ps).

The register is loaded with the arbiter's pick whenever it is empty or being taken, so the
ALU still starts one operation per cycle. When nothing is pending, a new post from the
tracker goes into the register directly, so a lone atomic is read in the cycle after its
post and the LLC-hit path is not touched.

The read is also gated by the write hold of the previous cycle, not of the current one.
``dbuf_amo_wr_ready`` comes out of the write placement of ``vh_dbuf_place``, about 960 ps
after its inputs in the unit run, and a hold of the current cycle would put that placement
in front of the read port as well. A read that starts in the first held cycle is replayed,
and after a hold the first read starts one cycle later. This costs throughput under write
backpressure only. ``unit_amo`` (``make test``) prints the cycles and replays of 40
back-to-back operations with and without backpressure.

``make synth UNIT=vh_amo`` on commit b4afb9d and with the register gives the figures below.
The path column is taken from the unit runs without the port delays of the SDC.

.. list-table::
   :header-rows: 1

   * - ``make synth UNIT=vh_amo``
     - Cells
     - Flops
     - Worst slack (ps)
     - Failing endpoints
     - Read request path (ps)
   * - Combinational request
     - 11,458
     - 1,548
     - +635
     - 0 of 2,194
     - 924 to ``amo_dbuf_rd_trk``, 1,240 to ``amo_dbuf_rd_beat``
   * - Registered request
     - 11,836
     - 1,557
     - +1,222
     - 0 of 2,204
     - 105 to ``amo_dbuf_rd_trk``, 143 to ``amo_dbuf_rd_valid``

In the unit runs of commit b4afb9d the path back, from the registered request through the
read arbiter of ``vh_dbuf_read`` to ``dbuf_amo_rd_ready`` (421 ps) and into the pick
arbiter of ``vh_amo`` (446 ps), is short.

ALU stages
----------

The ALU aligns the target word and computes in one stage, straight from the line buffer's
read output flops (``dbuf_rd_data``, ``dbuf_amo_opnd_data``). The alignment puts a 4:1
chunk mux, a 2:1 word mux and the 32/64-bit operand select in front of the add and the
compares. In a generic Yosys run of ``vh_amo`` (``synth -flatten`` and ``abc`` to simple
gates) the longest path is 134 gates, from ``q2_fields`` to ``s2_beat``, against 125 with
the alignment in a stage of its own. That run has no make target. The old value RAM and the
done register are written from the same stage, behind the ECC encoder.

The line buffer read port also compares the LLC, memory and CompData read addresses
with the ALU write that waits for its slot (``amo_dbuf_wr_valid``). That compare is built
from registers of ``vh_amo`` and sits beside the memory queue compares, so it adds one
input to the OR in front of the read arbiter.

Line buffer read address
------------------------

The LLC read request arrives late in the cycle, so the memory, CompData and ALU ports of
``vh_dbuf_read`` are picked without it, from a copy of the arbiter's mask (``rd_mask``).
The LLC request then only chooses between the LLC address and that pick, in the last gate
before the loads. That gate is built three times, once for each RAM half and once for
``r1_addr`` and the beat state lookups, each in an instance of ``vh_dbuf_read_addr``. The
module carries the ``keep_hierarchy`` attribute, because Yosys and ABC merge identical
combinational logic even when it is marked ``keep``. The mask copy costs no flop, since
Yosys merges it with the arbiter's own. With no request the address is the LLC one. The
checker asserts that every copy equals the address of the granted port and that the mask
copy follows the arbiter, and the ``vh_dbuf_read`` proof of ``make formal`` proves it.

With one select for all loads, the round-robin grant selected the read address, and one
inverter per address bit drove the read-address pins of the 24 line buffer macros,
``r1_addr`` and the beat state lookups (32 loads, 128 fF) in 840 ps. That path set the
worst slack of the full-size run of commit f69e3d5 (+3.9 ps). ``make synth UNIT=vh_dbuf``
on commit 5ec1e8a and with the copies gives the figures below. The worst path of both runs
is an arm input into the event queue or to ``dbuf_amo_wr_ready``, away from the read port.
The path columns give the delay from ``lld_dbuf_rd_valid`` to the endpoint, without the
port delay of the SDC.

.. list-table::
   :header-rows: 1

   * - ``make synth UNIT=vh_dbuf``
     - Cells
     - Flops
     - ``u_read`` cells
     - Worst slack (ps)
     - Failing endpoints
     - To the macro read address (ps)
     - To the read registers (ps)
   * - One select
     - 67,201
     - 7,828
     - 13,930
     - +180
     - 0 of 14,075
     - 1,187
     - 1,187 (``r1_addr``)
   * - Three copies
     - 67,041
     - 7,828
     - 13,768
     - +181
     - 0 of 14,074
     - 399
     - 665 (``r1_fill_psn``)

With the copies the worst read path from the LLC request goes through three gates to the
select of the RAM copies, where a buffer drives the select of the eight bits, and the last
NAND2x2 of a copy drives the 12 macro pins of its half (60 fF) in 210 ps. The path to the
read registers is the state copy followed by the 144-way lookup of ``r1_fill_psn``.

Line buffer write placement
---------------------------

``vh_dbuf_place`` places up to three writes a cycle on the two RAM halves: the registered
LLC return, the head of the inbound queue, and a shared slot that holds either the head of
the memory return queue or the ALU write. Its write port goes straight to the macro pins of
``vh_dbuf_read``. Two inputs that arrive a quarter period into the cycle would otherwise
start the placement chain. ``amo_dbuf_wr_valid`` decides through ``alu_first`` which write
owns the shared slot, and with it the address of the beat state lookups. ``iq_addr`` is the
address of the inbound head's own lookup, which says whether the head is free, dropped, or
fixed to half 0 or half 1.

We therefore run the placement eight times, once for each owner of the shared slot and each
of the four needs of the inbound head. The lookups of the LLC return and the queue head use
addresses from flops and feed every trial. At the end ``alu_first`` picks four of the trials
and the inbound head's need picks one of those, so the write port sees two mux levels after
the late lookup. The lookup itself is an AND-OR of the decoded address with the need of
every beat, which is formed from the beat state flops ahead of time. The queue head and the
ALU write are separate candidates for the pops and the beat state update, and they share
one SECDED encoder behind a mux on ``alu_first``. The path from ``amo_dbuf_wr_valid`` through
that encoder has 415 ps of slack in the run below, so a second encoder would buy nothing.

``make synth UNIT=vh_dbuf_place SET_W=6`` on commit af3dbcb (one placement) and with the
trials gives the figures below. The unit has no set count, so the run is also its full-size
logic. The worst path with the trials starts at ``iq_addr`` and runs through the beat decode,
the need lookup and the trial select to ``wr_en`` and ``wr_code``.

.. list-table::
   :header-rows: 1

   * - ``make synth UNIT=vh_dbuf_place SET_W=6``
     - Cells
     - Area (um^2)
     - Worst slack (ps)
     - From ``amo_dbuf_wr_valid`` (ps)
   * - One placement
     - 20,999
     - 2,570
     - +118
     - +118
   * - Eight trials
     - 21,965
     - 2,654
     - +280
     - +415

Full slice
----------

The README gives the figures of the last full-size run (``make synth`` on commit 322262c,
whose RTL is this tree's).

The fence and its debt records cost about 83,000 cells and 3,100 flops. ``make synth`` gave
662,234 cells (69,767 flops) on commit cca7ca3, just before the fence, and 745,514 cells
(72,834 flops) on commit cda910c, with it.

Unit synthesis
--------------

``make synth UNIT=vh_trk`` and ``make synth UNIT=vh_sf`` were last run on the RTL that
brought in the P1 set copies, and both units have changed since. The README gives the unit
runs of the units and submodules that this tree changes.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Flops
     - Logic area (um2)
     - Macros
     - Worst slack (ps)
     - Failing endpoints
   * - ``make synth UNIT=vh_trk``
     - 162,410
     - 14,498
     - 19,474
     - 0
     - +49.9
     - 0 of 24,197
   * - ``make synth UNIT=vh_sf``
     - 88,101
     - 6,165
     - 10,725
     - 264
     - +228
     - 0 of 28,356

The worst path of ``vh_sf`` is the P5 write address, which drives the write address pins of
all 264 SF macros.

``vh_snp`` is split by function, and its job table is split again into banks, because one
table of all 72 slots comes to about 40,000 cells. Three paths of ``vh_snp`` pass between
the job table and another submodule more than once in a cycle. The send pick goes from the
slots' sendable bits through ``vh_snp_send`` to the bank muxes, back for the lowest core and
into the slot registers. The SnpResp lookup goes through ``vh_snp_rsp`` and back, and the
report pick through ``vh_snp_report`` and back. The unit constraints give every port a
quarter of the clock, so the submodule runs do not time these paths, and
``make synth UNIT=vh_snp`` does. On commit 297129e it gives 47,330 cells (6,111 flops) and
+766 ps with no failing endpoint. Its worst path is the send pick, from the live bits of
``u_jobs_high`` to the slot registers of both tracker banks.

The back-invalidation bank never reports an owner, so it is built with ``OWNER_FIELDS=0``,
which leaves out the owner, owner-dirty and forward fields of its slots and ties their
reads to 0. In ``make synth UNIT=vh_snp`` on commit 5ec1e8a and after that change,
``u_jobs_bi`` goes from 5,203 cells (632 flops) to 4,919 cells (568 flops), and the unit
from 52,880 cells (6,218 flops) to 52,798 cells (6,154 flops). The unit saves less than the
bank because the two tracker banks, whose RTL is the same in both, were mapped to 219 more
cells in the second run. Both runs have no failing endpoint, and their worst path runs from
``ing_rsp_flit`` to the sent bits of ``u_jobs_high`` (+627 and +624 ps).

Snoop filter allocation way
---------------------------

The flag ``pipe_look_free_clean`` tells whether the back-invalidation entry offered to the
next victim has a generation that no core owes. It is the register ``offer_clean`` of
``vh_sf_bi_slot``, wired through ``vh_sf_bi`` and ``vh_sf`` without logic, but it arrives at
``vh_sf_pipe`` through a unit port. Filtering the class masks with it would put the class
priority, the pseudo-LRU walk and the victim and fits lookups between the port and the P3
outputs, which is more than the quarter clock that the unit constraints leave such a path.
P3 therefore picks the allocation way twice from its own registers, once from every class
(``p3_way_all``, used for a clean offer) and once without the ways whose holders owe the
offer (``p3_way_fit``), and the flag only selects the way, its victim bit and its own-slot
fits bit. ``pipe_look_miss`` and ``pipe_look_own_miss`` go straight into registers of
``vh_sf_bi_slot``, and the three ``sf_p3`` outputs pass through the replay decision of
``vh_dir_dec`` before they reach registers. A Yosys equivalence run (``equiv_make``,
``equiv_simple -seq 2``, ``equiv_induct``) showed the two-pick form equal to the single pick
at every output and register at ``SET_W`` 6 and 10. It was run by hand and is not part of
``make formal``.

``make synth UNIT=vh_sf_pipe SET_W=6`` gives 24,082 cells and +306 ps worst slack with no
failing endpoint of 4,389. The worst path runs from ``p3_pin`` through the owed filter, the
class priority and the tree walk to ``sf_p3_replay``, and the paths from
``pipe_look_free_clean`` have +959 ps.

Layout
------

The slice is laid out unit by unit (``make pnr``, or ``make pnr UNIT=<unit>``), each unit
with the configuration and constraints of ``make synth``, at the reduced set count
``SET_W=6`` (64 sets in the SF, LLC tags and LLC data, indexed by PA[16:11], every other
figure unchanged). ``syn/signoff.tcl`` then checks that every net is routed, that the
router reports no DRC violation, and that setup and hold (with recovery and removal) have no
negative slack at the WC and BC corners after routing, with extracted parasitics. It prints
the worst setup and hold slack of each corner, the cell count without fill, tap and decap
cells, and the core area, and ``python3 syn/table.py --layout`` tabulates them with the run
time and peak memory of the flow's steps. The layout table of the README gives these
figures for every unit with the commit of its run.

One layout of the whole slice does not fit this machine, even at the reduced size, because
the set count shrinks the arrays but hardly the logic around them. Units below about 40,000
cells at ``SET_W=6`` are laid out whole. The larger ones (``vh_trk``, ``vh_sf``,
``vh_dbuf``, ``vh_mem``, ``vh_snp`` and ``vh_lld``) are laid out submodule by submodule
(for example ``make pnr UNIT=vh_trk_cam``), because the tracker count is not a parameter.
The assembly of the laid-out parts is not built.

``syn/config.mk`` lays most units out at 40% utilization and makes two exceptions. The event
log and the row store of ``vh_mem``, the send side of ``vh_snp`` and the read side of the
line buffers (``vh_mem_ev``, ``vh_mem_rows``, ``vh_snp_send``, ``vh_dbuf_read``) are little
more than their register file macros, which are taller than a 40% core. For example, the
33.6 um macro of ``vh_mem_ev`` does not fit its 31.8 um square core. They are laid out at
25%. The tracker issue stage, the address CAM and the pin masks (``vh_trk_p0``,
``vh_trk_cam``, ``vh_trk_pin``) have more pins than the edge of a 40% core holds, and are
laid out at 30%. Hold is repaired to a margin of 25 ps (``HOLD_SLACK_MARGIN``), because
flops that write a register file macro directly otherwise end a few picoseconds short at BC
after routing (-2.8 ps in ``vh_amo``). For ``vh_trk_p0`` timing repair also aims for a setup
margin of 50 ps (``SETUP_SLACK_MARGIN``), because its detailed route came out 35 ps slower
than the global route estimate that repair had closed. The write ports of ``vh_dbuf_read``
get their hold repair without the resizer's buffer cap (``syn/hold_repair.tcl``).

Large units
~~~~~~~~~~~

The six large units are split at their submodules. A submodule that holds others is laid
out with them, so the leaves of the plan are the largest modules below the limit of about
40,000 cells. What remains of each unit after its submodules (the parent's own logic and
its RAM macros) can only be laid out once the submodule layouts can be placed in it as
blocks, which the flow here does not do. Cells are from ``make synth UNIT=<module>
SET_W=6`` where a run was made. A submodule that takes no set count is synthesized with its
default parameters, which for ``vh_sf_row`` are the field widths of the full-size slice.
``vh_sf_way`` and ``vh_dbuf_merge`` have no flops, so the SDC has no clock for them, and
they are laid out with their parents (``vh_sf`` and ``vh_dbuf_read``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Submodule
     - Cells
   * - ``vh_trk``
     - ``vh_trk_address``
     - 26,299
   * - ``vh_trk``
     - ``vh_trk_result``
     - 18,182
   * - ``vh_trk``
     - ``vh_trk_pin``
     - 11,991
   * - ``vh_trk``
     - ``vh_trk_cam``
     - 11,947
   * - ``vh_trk``
     - ``vh_trk_request``
     - 9,271
   * - ``vh_trk``
     - ``vh_trk_progress``, with ``vh_trk_wait`` and ``vh_trk_timer`` (4,326)
     - no run
   * - ``vh_trk``
     - ``vh_trk_pend``, with ``vh_trk_send``
     - no run
   * - ``vh_trk``
     - ``vh_trk_p0``
     - no run
   * - ``vh_trk``
     - ``vh_trk_hold``
     - no run
   * - ``vh_trk``
     - ``vh_trk_restore``
     - no run
   * - ``vh_trk``
     - ``vh_dir_stage``, with ``vh_dir_dec``, ``vh_dir_req`` and ``vh_dir_io``
     - no run
   * - ``vh_sf``
     - ``vh_sf_pipe``, with ``vh_sf_row`` (12,415)
     - no run
   * - ``vh_sf``
     - ``vh_sf_bi``, with ``vh_sf_bi_slot`` and ``vh_sf_bi_send``
     - no run
   * - ``vh_dbuf``
     - ``vh_dbuf_read``, with ``vh_dbuf_merge`` (7,567) and ``vh_dbuf_read_addr``
     - no run
   * - ``vh_dbuf``
     - ``vh_dbuf_arm``
     - no run
   * - ``vh_dbuf``
     - ``vh_dbuf_place``
     - no run
   * - ``vh_dbuf``
     - ``vh_dbuf_owe``
     - no run
   * - ``vh_mem``
     - ``vh_mem_wq``, with ``vh_mem_wd`` and ``vh_mem_axi_addr`` (49)
     - no run
   * - ``vh_mem``
     - ``vh_mem_rtn``
     - 3,514
   * - ``vh_mem``
     - ``vh_mem_ev``
     - 749
   * - ``vh_mem``
     - ``vh_mem_rows``
     - no run
   * - ``vh_mem``
     - ``vh_mem_serve``
     - no run
   * - ``vh_mem``
     - ``vh_mem_slots``
     - no run
   * - ``vh_lld``
     - ``vh_lld_rtn``
     - 9,570
   * - ``vh_lld``
     - ``vh_lld_fill``
     - no run
   * - ``vh_lld``
     - ``vh_lld_scrub``
     - 626
   * - ``vh_snp``
     - ``vh_snp_jobs``, two banks of 32 tracker slots and one of 8 back-invalidation slots
     - 18,965 (32 slots)
   * - ``vh_snp``
     - ``vh_snp_rsp``
     - 1,612
   * - ``vh_snp``
     - ``vh_snp_send``
     - 1,484
   * - ``vh_snp``
     - ``vh_snp_report``
     - 1,352


The fields of the 64 trackers are held in flops in three stores, each below the limit: the
request address (``vh_trk_address``), the requester, opcode and size (``vh_trk_request``),
both written once at allocation, and the decision marks and snoop results that later passes
write (``vh_trk_result``). At ``SET_W=6`` the three ``make synth`` runs on commit fe01b9a
come to 53,752 cells (7,744 flops), against 50,633 for a single store, and their worst
setup slack before placement lies between +941 and +981 ps.

The bank of the eight back-invalidation slots in ``vh_snp_jobs`` is the same module with
``N=8``. It has no run of its own, and it holds a quarter of the slots of a tracker bank.

Gate-level checks
-----------------

``make gate`` synthesizes the slice at ``SET_W=6`` and checks the netlist twice. First,
Icarus simulates it with the cell library's own models and the project's macro models
(``syn/models``) from unknown state through reset and array initialization
(``dv/gate/tb_gate_reset.sv``). Every control output (link credits, mesh valids, AXI
valids and readies, PREADY, PSLVERR and the interrupt) must be known from the third cycle
of reset on, initialization must end, and ID and STATUS must read back. Second, Yosys
flattens the netlist into logic with the cell functions of the Liberty files, and one
top-level test (``lat_llc_hit`` by default, ``GATE_TEST=<name>`` for another) runs on it in
Verilator with the array backdoor compiled out.

The netlist is synthesized with the flow of ``make synth`` and mapped with the same cells,
so Yosys must find a function for every cell it meets. The Liberty files give none for the
clock gates (``ICGx*``), which the netlist does not use, and the flattening checks the
hierarchy so that a cell without a model stops it there. The testbench instantiates
``vh_home`` with a ``SET_W`` override, which the netlist does not have, so the build lets
the override drop (``-Wno-PINNOTFOUND``) because the netlist fixes the set count.

The flattening runs ``async2sync`` after ``flatten``. An ASAP7 flop with asynchronous set
and reset would otherwise become a process that wakes on the clock and on the rising edges
of its set and reset nets. When Verilator starts the two reset synchronizer flops with the
internal reset already low, those nets never rise, and every flop behind the synchronizer
keeps its random start value until the first clock edge, where silicon holds it at reset
from power-up. With ``async2sync`` every flop output is forced to its set or reset value
while that net is active, and the flop loads the same value at each clock edge, so the
model follows the reset level from time zero. This matches the asynchronous flop as long as
every reset pulse spans a clock edge, which holds for the testbench's ``rst_n`` and for the
internal reset, released on a clock edge. The Icarus check keeps the library's own flop
models, whose unknown start values it accepts before the third cycle of reset.

The flattening also runs ``opt_clean -purge``, which removes the wires that ``flatten``
leaves for every cell pin without changing any cell. On the netlist of commit 342ccd9 it
takes the flat file of the whole slice from 229 MB to 119 MB and removes 2.07 million of
its 3.36 million wires. The model of the flat netlist is compiled with ``OPT_FAST=-O0``,
because the C++ compile, not the short test, takes most of the time. The model files of
``vh_regs`` compile in 11.8 s at ``-O0`` against 27.5 s at ``-O1`` on one job, with the
same peak memory, and the simulation runs about three times slower, which matters little
for one short test. These unit comparisons were made by hand on the flattened units and
have no make target.

RTL simulation has the same gap at power-up, because the RTL flops are edge-triggered
processes as well. We leave the RTL alone and place the checks instead. The reference
monitor checks the outputs in the power-up reset from the second clock edge on, and
``a_ready_low_in_reset`` applies once its reset has fallen or seen a clock edge. A reset
applied later falls while the clock runs and is checked from its first edge. The test runs
pass the test's seed to Verilator as well (``+verilator+seed+<n>``), so every seed starts
from its own flop and RAM contents.

The README gives the result of the last ``make gate`` run and the commit it ran on.
