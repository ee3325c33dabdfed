Vergennes-HN implementation
===========================

The slice is synthesized for ASAP7 with the OpenROAD flow against a 2,500 ps clock
(``make synth``, or ``make synth UNIT=<module>`` for one unit as top). The timing figures
here are taken from ``synth_timing.rpt`` at the slow corner before placement, where nets
are not yet buffered. A flop that drives a few hundred macro pins therefore shows a delay of
well over a nanosecond, and we treat such a net as an RTL problem rather than leave it to
placement. Cells exclude the macros, and area is split into logic and macro area.
``python3 syn/table.py`` tabulates the reports of every run under ``build/syn``.

RAM macros
----------

Every array of more than 4,096 bits sits behind ``vh_ram_1p`` or ``vh_ram_1r1w`` and is
tiled from the ASAP7 fake macros in synthesis. The simulation models of the macros are in
``syn/models``, and the wrappers keep a behavioural branch that the testbenches use. The
macro shape is chosen by the wrapper from the array size.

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
0.0424 and 0.0429 um2 from the LEF outlines), so the 2,048-row shape costs no macro area. It takes the LLC
data bank from 96 macros to 32, wastes 20 bits of each row instead of 92, and shrinks the
row multiplexer from 32 inputs to 4. The read path is unchanged: the port registers
(``PORT_REG``) drive the macro pins, the macro returns its row a cycle later and the row
select is registered beside it, so an LLC data read still takes two cycles and the LLC-hit
latency stays at 13 cycles. No ``vh_ram_1r1w`` array is stacked more than eight macros
deep, so those keep their shapes.

The macro branch of ``vh_ram_1p`` is not run by the testbenches. It was checked against the
behavioural branch with the ``syn/models`` macros in a Verilator run of 200,000 random
cycles (reads, writes and idle cycles, half of them to 16 fixed addresses) after every
address was written once, for 8,192 x 292, 512 x 292 and 4,096 x 100. The read data
matched in every cycle.

P1 set copies
-------------

The P1 set (``dir_p1_sla``, bits below ``SET_W``) is the read address of every SF and LLC
tag macro. The seven low bits go to the address pins of 352 macros, so one flop per bit
carried about 1.8 pF. ``vh_trk_p0`` now keeps one copy of the set per consumer group. The
copies load the same value, so every copy is written from an always block of its own with
the ``keep`` attribute, which the slang frontend puts on the flop cells and which stops
Yosys from merging them. ``make synth UNIT=vh_trk`` keeps all seven copies (70 flops).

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

The set interlock already compares against copies of its own (``lock_p1_set`` to
``lock_p4_set``). ``vh_llt`` and ``vh_excl`` take their copy through their existing
``dir_p1_sla`` port, with the upper bits from ``dir_p1_sla``.

Unit synthesis
--------------

The LLC data unit was synthesized as top before and after the change of macro shape, on the
tree before the P1 set copies (commit a332dfd) and with them. Both runs meet the
clock, and the worst path of each is the ``cmp_lld_book_ready`` input to the
``lld_cmp_book_valid`` output.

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

The unit loses 81,403 cells and 114,723 um2 (21%). Most of the cells were the 32-input row
multiplexers, and half of the flops were the copies of the port registers that each group
of eight macro rows kept. With four rows per bank one set of port registers is enough.

The two units whose ports changed with the P1 set copies were synthesized with them as
well. Both meet the clock with the same worst slack as before the copies. The worst path of
``vh_sf`` is the P5 write address, which drives the write address pins of all 264 SF macros
and still has 228 ps to spare.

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

Full slice
----------

The first full-size run (``make synth``) was made on commit a332dfd, before the P1 set
copies and the change of LLC data macro. The second was made on commit b4afb9d, which has
both but none of the RTL changes made since (the registered ALU read request below
included). Each took about 2 hours 45 minutes while other builds loaded the machine. The
third was made on commit 22423c7, with the registered ALU read request and the other fixes
of that release, in 2 hours 16 minutes beside four layouts and the test builds. It meets the
clock before placement with no failing endpoint.

.. list-table::
   :header-rows: 1

   * - ``make synth``
     - Cells
     - Flops
     - Macros
     - Logic area (um2)
     - Macro area (um2)
     - Worst slack (ps)
     - Failing endpoints
   * - First attempt, a332dfd
     - 676,812
     - 67,933
     - 773
     - 84,210
     - 648,121
     - -1,981
     - 2,566 of 177,080
   * - Second attempt, b4afb9d
     - 602,988
     - 65,727
     - 517
     - 76,388
     - 542,334
     - -230
     - 33 of 129,747
   * - Third attempt, 22423c7
     - 617,897
     - 66,872
     - 517
     - 78,332
     - 542,334
     - +185
     - 0 of 130,721

In the first attempt 2,532 of the failing endpoints start at the seven low bits of
``dir_p1_sla``. Each bit drives 359 to 362 loads (1,767 fF on bit 4), and the flop output
alone takes 2,939 ps. The table groups the failing endpoints by start and end point.

.. list-table::
   :header-rows: 1

   * - Start point
     - End point
     - Failing endpoints
     - Worst slack (ps)
   * - ``u_trk/u_p0/dir_p1_sla``
     - ``u_trk/u_seq/u_pin/dir_p2_pin_sf``, ``dir_p2_pin_llt``
     - 32
     - -1,981
   * - ``u_trk/u_p0/dir_p1_sla``
     - ``u_sf/p2_fwd``
     - 1
     - -1,399
   * - ``u_trk/u_p0/dir_p1_sla``
     - ``u_excl/p2_sla``
     - 7
     - -1,182
   * - ``u_trk/u_p0/dir_p1_sla``
     - P2 set of ``u_trk/u_p0``, ``u_sf``, ``u_sf/u_bi`` and ``u_llt``
     - 28
     - -1,018
   * - ``u_trk/u_p0/dir_p1_sla``
     - read address of the SF and LLC tag macros
     - 2,464
     - -489
   * - ``u_amo/op_pending``
     - ``u_dbuf.u_read`` read registers (``r1_wr``, ``r1_fill``, ``r1_addr`` and the like)
       and the read address of its macros
     - 34
     - -250

No other register on a failing path has a few hundred loads. The largest net on the
remaining paths, in the ``u_dbuf.u_read`` read address, has 34 loads, and the path from ``u_amo/op_pending``
fails because it crosses two units that each use most of the period. The pick arbiter of
``vh_amo`` takes about 1,450 ps to ``amo_dbuf_rd_valid`` and ``amo_dbuf_rd_trk``, which
are combinational from it, and the
read port of ``vh_dbuf_read`` takes about 1,280 ps more to its P1 registers. Each unit meets
the clock on its own, because the SDC gives each of its ports a quarter of the period.

The second attempt shows that the P1 set copies clear every path from ``dir_p1_sla``. The
largest copy loads 104 macro address pins (about 520 fF), against 1,767 fF before. All 33
failing endpoints of that run start at ``u_amo/op_pending`` and end in the read registers
of ``u_dbuf.u_read`` (-230 ps on ``r1_wr``) or the read address of its macros (-49 ps), the
path that the next section removes. No other path fails.

The slice was synthesized again at full size after the tracker, snoop engine and
back-invalidation changes. On commit 342ccd9 eight endpoints failed, the worst by 85 ps,
all starting at the beat mask of the LLC data scrub engine (``u_lld/u_scrub/scrub_left``)
and ending in the read registers of ``u_dbuf.u_read``. The scrub engine now keeps its next
beat and an any-left flag in flops, found from the next value of the mask, and on commit
b22a051 one endpoint was left at -6.7 ps. On commit f69e3d5 the worst slack was +3.9 ps
with no failing endpoint of 136,577, in 44 minutes. That path ran from the LLC data return
stage (``u_lld/u_rtn``) through the read arbiter of ``vh_dbuf_read`` to its read address,
and 835 ps of it was the last gate, which drove the 32 read-address pins of the line buffer
RAM without a buffer. The next section takes it apart.

On commit cca7ca3, before the failed-node fence, the worst slack was +227.9 ps with no
failing endpoint of 136,643. The slice had 662,234 cells (69,767 flops) and 517 macros, and
83,338 um2 of cell area beside 542,334 um2 of macros. The worst paths ran from the SF set
register of the last pipeline stage (``u_sf/p5_set``) to the write address of the SF state
macros.

The fence, the unconfirmed mark in the SF state word and the line buffer hold were then
synthesized twice. On commit 1af60a4 the worst slack was +183.4 ps with no failing endpoint
of 141,684 and 742,260 cells. On commit cda910c (the error completion of fenced requests and the SF
victim fix) the worst slack was +152.1 ps with no failing endpoint of 141,653, and the slice
had 745,514 cells (72,834 flops), so the fence and its debt records cost about 83,000 cells
and 3,100 flops.

The waits that open when the slice's own message leaves, the P0 order by last pass, the
aborted snoop jobs that still send, the kept data of buffer-sourced writes and the fenced
passes were synthesized on commit 95274d9. Its RTL is that of this release but for a
back-invalidation rule that was backed out afterwards and two later small fixes (the return
queue's detach and the fenced CleanShared's htid). The worst slack is +102.5 ps with no
failing endpoint of 147,209. The slice has 770,681 cells (76,029 flops) and 517 macros, and
96,043 um2 of cell area beside 542,334 um2 of macros. The worst paths still run from the read
pointer of the line buffers' inbound queue (``u_dbuf/u_arm/u_ing_queue``) through the writer
turn to the event queue in front of the RAS log (``u_dbuf/evq_mem``). The run took 62
minutes beside test builds.

ALU read request
----------------

The 34 endpoints from ``u_amo/op_pending`` failed because the read request of ``vh_amo``
was combinational from its 64-way pick arbiter, and the read port of ``vh_dbuf_read``
compares, arbitrates and selects the beat state from that request in the same cycle.
``vh_amo`` now keeps the request in a register (``rq_valid``, ``rq_trk``, ``rq_beat``).
The register is loaded with the arbiter's pick whenever it is empty or being taken, so the
ALU still starts one operation per cycle. When nothing is pending, a new post from the
tracker goes into the register directly. A lone atomic is therefore read in the cycle after
its post, as before, and the LLC-hit path is not touched.

The read is also gated by the write hold of the previous cycle instead of the current one.
``dbuf_amo_wr_ready`` comes out of the write placement of ``vh_dbuf_place``, about 960 ps
after its inputs in the unit run, and the current hold put that placement in front of the
read port as well. A read that starts in the first held cycle is replayed, and after a hold
the first read starts one cycle later than before. This costs throughput under write
backpressure only. In ``unit_amo`` 40 back-to-back operations still take 46 cycles without
backpressure, but 179 cycles instead of 122 with it (27 replays instead of 14). The slice
figures did not move: ``lat_llc_hit`` and ``lat_llc_hit_scrub`` 13 cycles,
``atomic_contention_1``, ``_2`` and ``_4`` 745, 1,471 and 2,943 cycles, and
``atomic_distinct`` 0.199 operations per cycle, the same as on commit b4afb9d.

Both units were synthesized as top before (commit b4afb9d) and after the change. The
``vh_dbuf`` RTL is unchanged, so its run was not repeated. The path figures are taken from
the unit runs, without the port delays of the SDC.

.. list-table::
   :header-rows: 1

   * - ``make synth``
     - Cells
     - Flops
     - Worst slack (ps)
     - Failing endpoints
     - Read request path (ps)
   * - ``vh_amo`` before
     - 11,458
     - 1,548
     - +635
     - 0 of 2,194
     - 924 to ``amo_dbuf_rd_trk``, 1,240 to ``amo_dbuf_rd_beat``
   * - ``vh_amo`` after
     - 11,836
     - 1,557
     - +1,222
     - 0 of 2,204
     - 105 to ``amo_dbuf_rd_trk``, 143 to ``amo_dbuf_rd_valid``
   * - ``vh_dbuf``
     - 64,110
     - 7,244
     - +284
     - 0 of 13,385
     - 1,400 from ``amo_dbuf_rd_trk`` to ``u_read/r1_addr``

In ``vh_dbuf`` 840 ps of the request path are one unbuffered inverter driving the read
address. Before the change the two halves added up to 2,640 ps against 2,314 ps required,
and now to about 1,500 ps. The path back, from the registered request through the read
arbiter of ``vh_dbuf_read`` to ``dbuf_amo_rd_ready`` (421 ps) and into the pick arbiter of
``vh_amo`` (446 ps), is short.

The third full-size run, on commit 22423c7, shows the slice with the change. No endpoint
fails. The worst path now starts at the scrub counter of ``u_lld/u_scrub``
(``scrub_left``) and ends in the read registers of ``u_dbuf.u_read`` (``r1_wr``, +185 ps),
and the next are the P5 write address of ``u_sf`` into the SF state macros (+228 ps, the
same path as in the unit run).

ALU stages
----------

The ALU aligns the target word and computes in one stage, straight from the line buffer's
read output flops (``dbuf_rd_data``, ``dbuf_amo_opnd_data``). The alignment puts a 4:1
chunk mux, a 2:1 word mux and the 32/64-bit operand select in front of the add and the
compares. In a generic Yosys run of ``vh_amo`` (``synth -flatten`` and ``abc`` to simple
gates) the longest path is 134 gates, from ``q2_fields`` to ``s2_beat``, against 125 with
the alignment in a stage of its own. The old value RAM and the done register are written
from the same stage, behind the ECC encoder. The change has not been through ``make synth`` or a unit
layout yet. The last ``vh_amo`` layout had +892 ps of setup slack at WC, and the full-size
run had its worst paths in the line buffers, away from the ALU.

The line buffer read port also compares the LLC, memory and CompData read addresses
with the ALU write that waits for its slot (``amo_dbuf_wr_valid``). That compare is built
from registers of ``vh_amo`` and sits beside the memory queue compares, so it adds one
input to the OR in front of the read arbiter.

Line buffer read address
------------------------

On commit f69e3d5 the worst path of the slice (+3.9 ps) ran from the LLC data return stage
(``u_lld/u_rtn``) into the read port of ``vh_dbuf_read``. The LLC read request arrives late
in the cycle, and it went through the round-robin arbiter to the encoded grant, which then
selected the read address. One inverter per address bit drove the read-address pins of the
24 line buffer macros, ``r1_addr`` and the beat state lookups, 32 loads and 128 fF in all,
and took 840 ps.

The memory, CompData and ALU ports are now picked without the LLC request, from a copy of
the arbiter's mask (``rd_mask``). The LLC request then only chooses between the LLC address
and that pick, in the last gate before the loads. That gate is built three times, once for
each RAM half and once for ``r1_addr`` and the beat state lookups, each in an instance of
``vh_dbuf_read_addr``. The module carries the ``keep_hierarchy`` attribute, because Yosys
and ABC merge identical combinational logic even when it is marked ``keep``. The mask copy
costs no flop, since Yosys merges it with the arbiter's own. With no request the address is
the LLC one, as before. The checker asserts that every copy equals the address of the
granted port and that the mask copy follows the arbiter.

``vh_dbuf`` was synthesized as top before (commit 5ec1e8a) and after the change. The worst
path of both runs is an arm input into the event queue or to ``dbuf_amo_wr_ready``, away
from the read port. The path columns give the delay from ``lld_dbuf_rd_valid`` to the
endpoint, without the port delay of the SDC.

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
   * - Before
     - 67,201
     - 7,828
     - 13,930
     - +180
     - 0 of 14,075
     - 1,187
     - 1,187 (``r1_addr``)
   * - After
     - 67,041
     - 7,828
     - 13,768
     - +181
     - 0 of 14,074
     - 399
     - 665 (``r1_fill_psn``)

The worst read path from the LLC request now goes through three gates to the select of the
RAM copies, where a buffer drives the select of the eight bits, and the last NAND2x2 of a
copy drives the 12 macro pins of its half (60 fF) in 210 ps. The path to the read registers
is the state copy followed by the 144-way lookup of ``r1_fill_psn``. The whole slice was not
synthesized again with the change.

Snoop filter allocation way
---------------------------

The unit layout of ``vh_sf_pipe`` at ``SET_W=6`` failed setup at WC by 197 ps. Every failing
path ran from ``pipe_look_free_clean`` to ``sf_p3_replay``, ``pipe_look_miss``,
``sf_p3_victim_valid``, ``pipe_look_own_miss`` or ``sf_p3_bi_full``. The flag tells whether the
buffer entry offered to the next victim has a generation that no core owes. It entered the
class masks of the allocation way, so the class priority, the pseudo-LRU walk and the lookups
of the victim and fits bits at the chosen way all lay between the flag and the outputs.

The way is now picked twice from the P3 registers, once from the unfiltered classes for a
clean offer (``p3_way_all``) and once without the ways whose holders owe the offer
(``p3_way_fit``). The flag selects the way, its victim bit and its own-slot fits bit, and only
a few gates of the replay and buffer decisions follow. The fits bit for the offer itself is
read only when the flag is low, so it needs no select. The behaviour is unchanged, and a Yosys
equivalence run (``equiv_make``, ``equiv_simple`` and ``equiv_induct``) of the old and new
module proves every output and register equal at ``SET_W`` 6 and 10.

In the slice the flag is the register ``offer_clean`` of ``vh_sf_bi_slot``, wired through
``vh_sf_bi`` and ``vh_sf`` without logic. ``pipe_look_miss`` and ``pipe_look_own_miss`` go
straight into registers of ``vh_sf_bi_slot`` (``miss_last`` and ``own_miss_last``). The three
``sf_p3`` outputs pass through the replay decision of ``vh_dir_dec`` before they reach
registers, among them the enables of the 64 tracker entries.

.. list-table::
   :header-rows: 1

   * - ``make synth UNIT=vh_sf_pipe SET_W=6``
     - Cells
     - Worst slack (ps)
     - Failing endpoints
     - From ``pipe_look_free_clean`` (ps)
   * - Before
     - 23,405
     - -215
     - 6 of 4,389
     - -215
   * - After
     - 24,082
     - +306
     - 0 of 4,389
     - +959

The worst path is now a register to output path of 1,569 ps, from ``p3_pin`` through the
filtered class masks and the tree walk to ``sf_p3_replay``. The unit has not been laid out
again with the change.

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
the whole slice (the ``u_amo`` to ``u_dbuf`` path above is one).

In a unit layout the register on the other side of a port sits on the same clock tree as
the unit's own flops, so the SDC times a unit's ports from the clock at one of its register
clock pins (``-reference_pin``). Timed from the ideal clock instead, every input that goes
straight into a flop failed hold by the clock insertion delay at CTS (479 endpoints of
``vh_egr`` at about -103 ps, more than the flow would buffer). The slice's own ports are
timed from the clock port.

The synchronizer in ``vh_home`` releases the reset, and its output drives only
asynchronous reset pins. The port handshakes that must be low in reset (link credits, mesh
and AXI valids, AXI readies and PREADY) are gated by four enable flops, one per port group,
which the reset clears and which rise one cycle after its release. The slice's ``rst_n``
port feeds the synchronizer and also clears the egress credit counters, so the constraints
time it as a synchronous input. A unit's ``rst_n`` port is the
synchronizer's output and is timed like the other inputs, so recovery and removal are
checked on every reset pin of a unit layout (``syn/signoff.tcl`` turns the checks on).
Before placement the reset net is one ideal net, so ``syn/timing.tcl`` times data pins only.

The first full-size run splits as follows by the instances under ``vh_home``
(``python3 syn/table.py --units``). The ``vh_home`` row holds what the flow flattened into
the top, which is ``vh_egr``, the reset synchronizer and the port enables.

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Flops
     - Area (um2)
     - Macros
     - Macro area (um2)
   * - u_trk
     - 162,418
     - 14,428
     - 19,466
     - 0
     - 0
   * - u_lld
     - 126,730
     - 8,249
     - 14,568
     - 384
     - 528,000
   * - u_sf
     - 86,942
     - 6,165
     - 10,613
     - 264
     - 72,600
   * - u_dbuf
     - 57,652
     - 6,260
     - 7,478
     - 27
     - 7,288
   * - u_mem
     - 57,564
     - 6,915
     - 7,452
     - 7
     - 1,697
   * - u_snp
     - 48,052
     - 6,047
     - 5,958
     - 1
     - 275
   * - u_arb
     - 33,308
     - 5,624
     - 4,639
     - 0
     - 0
   * - u_cmp
     - 24,816
     - 4,966
     - 3,677
     - 0
     - 0
   * - u_llt
     - 24,189
     - 1,742
     - 3,012
     - 88
     - 24,200
   * - u_ras
     - 18,947
     - 2,063
     - 2,416
     - 0
     - 0
   * - u_excl
     - 12,104
     - 1,572
     - 1,590
     - 0
     - 0
   * - u_amo
     - 11,593
     - 1,548
     - 1,534
     - 2
     - 459
   * - u_ing
     - 6,554
     - 1,321
     - 969
     - 0
     - 0
   * - u_regs
     - 4,124
     - 519
     - 538
     - 0
     - 0
   * - vh_home
     - 1,819
     - 514
     - 302
     - 0
     - 0

Every unit was also synthesized on its own as top (``make synth UNIT=<unit>``). Each row is
the last run of that unit. The ``vh_lld`` and ``vh_trk`` rows include the macro change and
the P1 set copies. The fixes of this release to ``vh_arb``, ``vh_dbuf``, ``vh_mem``,
``vh_regs``, ``vh_sf`` and the rest of ``vh_trk`` came after the runs and have not been
synthesized. Every unit met the 2,500 ps clock on its own.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Worst slack (ps)
   * - vh_trk
     - 162,410
     - 14,498
     - 0
     - +49.9
   * - vh_lld
     - 46,054
     - 4,513
     - 128
     - +610
   * - vh_sf
     - 88,101
     - 6,165
     - 264
     - +228
   * - vh_dbuf
     - 59,641
     - 6,292
     - 27
     - +327
   * - vh_mem
     - 57,709
     - 6,915
     - 7
     - +367
   * - vh_snp
     - 46,858
     - 6,047
     - 1
     - +884
   * - vh_arb
     - 32,744
     - 5,624
     - 0
     - +81
   * - vh_cmp
     - 24,850
     - 4,966
     - 0
     - +832
   * - vh_llt
     - 24,337
     - 1,742
     - 88
     - +446
   * - vh_ras
     - 18,856
     - 2,063
     - 0
     - +1,282
   * - vh_excl
     - 12,564
     - 1,572
     - 0
     - +1,041
   * - vh_amo
     - 11,456
     - 1,548
     - 2
     - +635
   * - vh_ing
     - 6,466
     - 1,321
     - 0
     - +858
   * - vh_regs
     - 4,128
     - 519
     - 0
     - +1,120
   * - vh_egr
     - 1,637
     - 479
     - 0
     - +1,646

Layout
------

The slice is laid out unit by unit (``make pnr``, or ``make pnr UNIT=<unit>``), each unit
with the configuration and constraints of ``make synth``, at the reduced set count
``SET_W=6`` (64 sets in the SF, LLC tags and LLC data, indexed by PA[16:11], every other
figure unchanged).
``syn/signoff.tcl`` then checks that every net is routed, that the router reports no DRC
violation, and that setup and hold (with recovery and removal) have no negative slack at
the WC and BC corners after routing, with extracted parasitics. It prints the worst setup
and hold slack of each corner, the cell count without fill, tap and decap cells, and the
core area, and ``python3 syn/table.py --layout`` tabulates them with the run time and
peak memory of the flow's steps.

One layout of the whole slice does not fit this machine, even at the reduced size, because
the set count shrinks the arrays but hardly the logic around them. Units below about 40,000
cells at ``SET_W=6`` are laid out whole. The larger ones (``vh_trk``, ``vh_sf``,
``vh_dbuf``, ``vh_mem``, ``vh_snp`` and ``vh_lld``) are laid out submodule by submodule
(for example ``make pnr UNIT=vh_trk_cam``), because the tracker count is not a parameter.
The assembly of the laid-out parts is not built.

The runs of ``vh_egr``, ``vh_regs`` and ``vh_ing`` were made before ``syn/signoff.tcl``
reported each corner, so they give the worst of both. The run time is the sum of the flow's
steps, synthesis included, on a machine shared with other layouts, a full-size synthesis,
the gate-level build and the CI runs. Hold is repaired to a margin of 25 ps
(``HOLD_SLACK_MARGIN``) since the ``vh_amo`` run, whose register file macro took its write
data straight from flops and failed hold at BC by 2.8 ps. Runs have been lost to the
kernel when the machine ran out of memory (``vh_ras`` in detailed routing three times,
``vh_cmp`` once), and others were stopped to leave memory to the gate-level build. The
tracker issue stage (``vh_trk_p0``, 3,548 pins) does not fit its pins on the edge of a
core at 40% utilization, so it is laid out at 30%, as the event log of ``vh_mem`` and the
send side of ``vh_snp`` are laid out at 25% to fit their register file macros. The row
store of ``vh_mem`` joined them after its first run stopped in macro placement, with a
37.6 um tall register file macro and its halo in a 34.6 um core.

The layout table of the README gives the figures of each run: cells without fill, tap
and decap cells, core area, worst setup and hold slack at WC and BC, router DRC count and
run time, with the commit of the run.

Large units
~~~~~~~~~~~

The six large units are split at their submodules. A submodule that holds others is laid
out with them, so the leaves of the plan are the largest modules below the limit of about
40,000 cells. What remains of each unit after its submodules (the parent's own logic and
its RAM macros) can only be laid out once the submodule layouts can be placed in it as
blocks, which the flow here does not do yet. Cells are from ``make synth UNIT=<module>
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
     - not known
   * - ``vh_trk``
     - ``vh_trk_pend``, with ``vh_trk_send``
     - not known
   * - ``vh_trk``
     - ``vh_trk_p0``
     - not known
   * - ``vh_trk``
     - ``vh_trk_hold``
     - not known
   * - ``vh_trk``
     - ``vh_trk_restore``
     - not known
   * - ``vh_trk``
     - ``vh_dir_stage``, with ``vh_dir_dec``, ``vh_dir_req`` and ``vh_dir_io``
     - not known
   * - ``vh_sf``
     - ``vh_sf_pipe``, with ``vh_sf_row`` (12,415)
     - not known
   * - ``vh_sf``
     - ``vh_sf_bi``, with ``vh_sf_bi_slot`` and ``vh_sf_bi_send``
     - not known
   * - ``vh_dbuf``
     - ``vh_dbuf_read``, with ``vh_dbuf_merge`` (7,567) and ``vh_dbuf_read_addr``
     - not known
   * - ``vh_dbuf``
     - ``vh_dbuf_arm``
     - not known
   * - ``vh_dbuf``
     - ``vh_dbuf_place``
     - not known
   * - ``vh_mem``
     - ``vh_mem_wq``, with ``vh_mem_wd`` and ``vh_mem_axi_addr`` (49)
     - not known
   * - ``vh_mem``
     - ``vh_mem_rtn``
     - 3,514
   * - ``vh_mem``
     - ``vh_mem_ev``
     - 749
   * - ``vh_mem``
     - ``vh_mem_rows``
     - not known
   * - ``vh_mem``
     - ``vh_mem_serve``
     - not known
   * - ``vh_mem``
     - ``vh_mem_slots``
     - not known
   * - ``vh_lld``
     - ``vh_lld_rtn``
     - 9,570
   * - ``vh_lld``
     - ``vh_lld_fill``
     - not known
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
write (``vh_trk_result``). Together they come to 53,752 cells (7,744 flops), against 50,633
for the single store they replace, and the worst setup slack before placement of the three
runs is between +941 and +981 ps.

``vh_snp`` is split by function, and its job table is split again into banks, because one
table of all 72 slots comes to about 40,000 cells. The bank of the eight back-invalidation
slots is the same module with ``N=8`` and was not synthesized on its own, but it holds a
quarter of the slots of a tracker bank. Three paths of ``vh_snp`` pass between the job table and
another submodule more than once in a cycle. The send pick goes from the slots' sendable bits
through ``vh_snp_send`` to the bank muxes, back for the lowest core and into the slot
registers. The SnpResp lookup goes through ``vh_snp_rsp`` and back, and the report pick through
``vh_snp_report`` and back. The unit constraints give every port a quarter of the clock,
so the submodule runs do not time these paths. ``make synth UNIT=vh_snp`` on commit 297129e,
after the split, times them. It gives 47,330 cells (6,111 flops) and +766 ps with no failing
endpoint, against +884 ps before the split. Its worst path is the send pick, from the live
bits of ``u_jobs_high`` to the slot registers of both tracker banks.

The back-invalidation bank never reports an owner, so it is built with ``OWNER_FIELDS=0``,
which leaves out the owner, owner-dirty and forward fields of its slots and ties their
reads to 0. ``make synth UNIT=vh_snp`` was run before (commit 5ec1e8a) and after the
change. ``u_jobs_bi`` goes from 5,203 cells (632 flops) to 4,919 cells (568 flops), and the
unit from 52,880 cells (6,218 flops) to 52,798 cells (6,154 flops). The unit saves less
than the bank because the two tracker banks, whose RTL did not change, were mapped to 219
more cells in the second run. Both runs have no failing endpoint, and their worst path runs
from ``ing_rsp_flit`` to the sent bits of ``u_jobs_high`` (+627 and +624 ps).

The first layout of ``vh_mem_ev`` stopped in floorplanning, because its register file
macro (33.6 um tall) does not fit the 31.8 um square core that 40% utilization gives a unit
of its size. ``vh_snp_send`` stopped the same way. ``syn/config.mk`` lays both out at
25%.

Gate-level checks
-----------------

``make gate`` synthesizes the slice at ``SET_W=6`` and checks the netlist twice. First,
Icarus simulates it with the cell library's own models and the project's macro models
(``syn/models``) from unknown state through reset and array initialization
(``dv/gate/tb_gate_reset.sv``), and every control output (link credits, mesh valids, AXI
valids and readies, PREADY, PSLVERR and the interrupt) must be known from the third cycle of
reset on, initialization must end, and ID and STATUS must read back. Second, Yosys flattens
the netlist into logic with the cell functions of the Liberty files, and one top-level test
(``lat_llc_hit`` by default, ``GATE_TEST=<name>`` for another) runs on it in Verilator with
the array backdoor compiled out.

The netlist is synthesized with the flow of ``make synth`` and mapped with the same cells,
so Yosys must find a function for every cell it meets. The Liberty files give none for the
clock gates (``ICGx*``), which the netlist does not use, and the flattening now checks the
hierarchy so that a cell without a model stops it there. The testbench instantiates
``vh_home`` with a ``SET_W`` override, which the netlist no longer has, and Verilator stops
on that by default. The build lets the override drop, because the set count is fixed by
the netlist. The testbench is compiled like the test builds (split files, ccache), because
the flat netlist is several hundred thousand cells, but without C++ optimization.

The flattening was tried on the layout netlist of ``vh_excl``. The ASAP7 flops become
plain Yosys flops (``$_DFF_P_``, and ``$_DFFSR_PPP_`` for those with asynchronous set and
reset), and Verilator built the result (47,653 cells) in 14 minutes on the loaded machine.

The first netlist was synthesized at ``SET_W=6`` from the tree before this release's RTL
fixes and before the LLC data macro change. On it the reset check passed: every control
output was known from the third cycle of reset on, initialization ended 80 cycles after
reset, and ID and STATUS read back. Its first flattening skipped the modules of the netlist
that still held processes, so it was stopped.

A second netlist, of commit b4afb9d, passed the same reset check, and its Verilator build
stopped on the ``SET_W`` override of the old recipe.

The third complete run of ``make gate`` (``JOBS=2``) was made on commit 342ccd9 and took
about 2 hours 40 minutes on the shared machine, most of it in the Verilator build of the
flat netlist (221 MB of Verilog, 984 C++ files, 14.5 GB of memory for Verilator itself).
The reset check passed again: every control output was known from the third cycle of
reset on, initialization ended 80 cycles after reset, and ID and STATUS read back. The
top-level test ``lat_llc_hit`` then failed on the netlist during reset. At cycle 5 the
reference monitor saw a link credit, a mesh flit and an AXI W valid while ``rst_n`` was
low. The test starts every flop at a random value (``+verilator+rand+reset+2``). Run on the
same binary with every flop starting at 0 or every flop starting at 1, the test passed, with
the LLC-hit latency at 13 cycles as in RTL simulation.

The cause was the flop model of that flattening, not the netlist. Each ASAP7 flop with
asynchronous set and reset became a process that wakes on the clock and on the rising edges
of its set and reset nets. When Verilator starts the two reset synchronizer flops with the
internal reset already low, those nets are active from time zero and never rise, so every
flop behind the synchronizer keeps its random value until the first clock edge. That edge
is at time 5, the reported cycle, and the reference monitor samples the outputs there before
the flops update. In silicon the reset level holds these flops from power-up. The Icarus
check cannot see this, because its flops start unknown and it accepts unknown outputs
before the third cycle of reset.

We reproduced the failure on the ``vh_ing`` module of the same netlist, driven by a copy of
the top-level synchronizer cells and flattened with the same commands. Started from random
values and sampled at every clock edge with ``rst_n`` low, a link credit or an ingress valid
was high at the first edge in 11 of 20 seeds, which were exactly the seeds in which the
internal reset started low.

The flattening now runs ``async2sync`` after ``flatten``. Every flop output is then forced
to its set or reset value while that net is active, and the flop loads the same value at
each clock edge, so the model follows the reset level from time zero. This matches the
asynchronous flop as long as every reset pulse spans a clock edge, which holds for the
testbench's ``rst_n`` and for the internal reset, released on a clock edge. The Icarus check
keeps the library's own flop models. With the change, the ``vh_ing`` harness left reset with
every output low in all 40 seeds tried, 19 of them with the internal reset starting low.
Otherwise the two models agree. Run side by side from all-0 and from all-1 state for
3,000 cycles with random inputs and a 5-cycle reset every 700 cycles, the old and the new
flattening of the ``vh_ing`` harness drove the same 598 output bits at every rising clock
edge and shortly after every falling one.

``make gate JOBS=2`` was then run again on commit 488fc50, whose RTL is that of commit
a08115c. The reset check in Icarus passed as before, and ``lat_llc_hit`` passed on the
flattened netlist from random flop state, with the LLC-hit latency at 13 cycles. The run
took 1 hour 56 minutes on the shared machine, and Verilator held 10.9 GB through the whole
C++ compile, against 14.8 GB before. The flat netlist came to 124 MB. The RTL fixes made
after that commit have not been through ``make gate``.

RTL simulation has the same gap, because the RTL flops are edge-triggered processes as well,
and the flattening change cannot reach it. The test runs used Verilator's default seed, where
it does not show. With ``+verilator+seed+1`` to ``+verilator+seed+30``, ``lat_llc_hit`` on
the RTL failed at time 5 in 7 of the 30 runs, either in the reference monitor or in the APB
checker's ``a_ready_low_in_reset``.

We left the RTL alone and moved the checks instead. The reference monitor checks the outputs
in the power-up reset from the second clock edge on, and ``a_ready_low_in_reset`` applies once
its reset has fallen or seen a clock edge. A reset applied later still falls while the clock
runs and is checked from its first edge. With this change ``lat_llc_hit`` passed in all 30 of
those runs. The register unit testbench holds its reset low from time zero, and with Verilator
seeds 1 to 30 it failed ``a_ready_low_in_reset`` at time 5 in 18 runs with the old check and
passed all 30 with the new one. The test runs now pass the test's seed to Verilator as well, so every seed starts
from its own flop and RAM contents.

The flattening also runs ``opt_clean -purge``, which removes the wires that ``flatten``
leaves for every cell pin (2.07 million of the 3.36 million wires of the failing flat
netlist) without changing any cell. Flattened with the new commands, that netlist of the
whole slice came to a file of 119 MB instead of 229 MB, with 1.91 million wires, and each
of its 72,365 flops became a process on the clock alone. Yosys took 443 seconds and 6.8 GB
for it, against 400 seconds and 6.4 GB before. The table gives the Verilator figures for two
flattened units of the same netlist, each built alone.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Unit and recipe
     - Flat Verilog
     - Verilator memory
     - Verilator time (elaborate and convert)
   * - ``vh_ing``, old recipe
     - 1.97 MB
     - 113 MB
     - 6.1 s
   * - ``vh_ing``, new recipe
     - 0.60 MB
     - 57 MB
     - 2.7 s
   * - ``vh_regs``, old recipe
     - 1.58 MB
     - 121 MB
     - 10.7 s
   * - ``vh_regs``, new recipe
     - 0.95 MB
     - 98 MB
     - 9.0 s

The generated C++ shrank from 0.88 MB to 0.44 MB for ``vh_ing`` but grew from 2.23 MB to
2.37 MB for ``vh_regs``, because ``async2sync`` adds gating at the input and the output of
every flop with asynchronous set or reset, and nearly every flop of ``vh_regs`` has one.

Most of the last Verilator build went into the C++ compile (3,958 of 6,573 seconds), so the
model is now compiled with ``OPT_FAST=-O0``. The model files of ``vh_regs`` compiled in
11.8 seconds at ``-O0`` against 27.5 seconds at ``-O1`` on one job, with the same peak
memory. The simulation runs slower, about three times on the ``vh_ing`` comparison above,
which matters little for a single short test.
