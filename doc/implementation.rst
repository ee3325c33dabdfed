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
tree before the P1 set copies (commit a332dfd) and on this branch. Both runs meet the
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

The two units whose ports changed with the P1 set copies were synthesized on this branch as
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
copies and the change of LLC data macro. The second is made on this branch with both.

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
   * - Second attempt, this branch
     - no report yet
     -
     -
     -
     -
     -
     -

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

What still fails
----------------

After the first attempt, one group of paths is left that the P1 set copies do not touch.

.. list-table::
   :header-rows: 1

   * - Path
     - Slack in the first attempt (ps)
     - Proposed fix
   * - ``u_amo/op_pending`` to the ``u_dbuf.u_read`` read registers
     - -250 (34 endpoints)
     - Register the operand read request of ``vh_amo`` (``amo_dbuf_rd_valid``,
       ``amo_dbuf_rd_trk``, ``amo_dbuf_rd_beat``) after the pick arbiter, with the
       ``dbuf_amo_rd_ready`` handshake moved to the registered request. This costs
       one cycle on the operand read of every atomic, which the atomic contention
       figures must then absorb, but not on the LLC-hit read.

The second full-size run will show whether the copies clear every path from
``dir_p1_sla``. The largest of them loads 104 macro address pins (about 520 fF), against
1,767 fF before.
