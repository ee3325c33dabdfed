Vergennes-HN interface specification
====================================

Vergennes-HN is one slice of the directory home node of a 32-core server processor. The
chip has 32 slices on its mesh, and each slice is the point of coherence for the cache
lines whose physical address hashes to it. A slice keeps a snoop filter (SF) that lists,
for every line held in any of the 32 private L2 caches, which cores may hold it and which
core owns it. It also keeps a 1 MB victim-style last-level cache (LLC) slice and 64
transaction trackers. It receives requests from cores and I/O agents on the mesh, sends
snoops to cores, returns data from the LLC, from memory or by asking a core to forward
it, and writes dirty data back to memory over an AXI4 master port.

This document describes everything that is visible at the ports and registers. It is
the reference for the testbench and the reference model. The internal organization is
described in the architecture document.

Ports
-----

The slice has one clock and one asynchronous active-low reset.

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Clock, 400 MHz target
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low, asserted at once and released synchronously inside the
       slice. It must rise synchronously to ``clk`` (see `Reset and initialization`_)
   * - ``strap_node_id``
     - in
     - 7
     - Mesh node ID of this slice, used as the source of every outbound flit
   * - ``strap_slice_idx``
     - in
     - 5
     - Index of this slice in the address hash
   * - ``req_in_valid``, ``req_in_flit``
     - in
     - 1, 81
     - Request channel from the mesh
   * - ``snp_in_valid``, ``snp_in_flit``
     - in
     - 1, 84
     - Snoop channel from the mesh (never used by a legal sender)
   * - ``rsp_in_valid``, ``rsp_in_flit``
     - in
     - 1, 46
     - Response channel from the mesh
   * - ``dat_in_valid``, ``dat_in_flit``
     - in
     - 1, 334
     - Data channel from the mesh
   * - ``req_in_crd``, ``snp_in_crd``, ``rsp_in_crd``, ``dat_in_crd``
     - out
     - 1 each
     - Link-credit pulses to the mesh, one credit per cycle asserted
   * - ``snp_out_valid``, ``snp_out_flit``
     - out
     - 1, 84
     - Snoops to cores
   * - ``rsp_out_valid``, ``rsp_out_flit``
     - out
     - 1, 46
     - Responses to requesters
   * - ``dat_out_valid``, ``dat_out_flit``
     - out
     - 1, 334
     - Data to requesters
   * - ``snp_out_crd``, ``rsp_out_crd``, ``dat_out_crd``
     - in
     - 1 each
     - Link-credit pulses from the mesh
   * - ``axi_aw*``, ``axi_w*``, ``axi_b*``, ``axi_ar*``, ``axi_r*``
     - 
     - 
     - AXI4 master to the memory controller (see `Memory port`_)
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``, ``apb_paddr``, ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``
     - in
     - 1, 1, 1, 12, 32, 4, 3
     - APB4 register port
   * - ``apb_prdata``, ``apb_pready``, ``apb_pslverr``
     - out
     - 32, 1, 1
     - APB4 register port
   * - ``irq``
     - out
     - 1
     - Error interrupt, level, high while any enabled RAS status bit is set

Link layer
----------

Every mesh channel is credited. A sender may send one flit per credit it holds, and a
valid flit is transferred in every cycle in which ``*_valid`` is high. There is no ready
signal.

Inbound, the slice gives 8 credits per channel. After reset and array initialization it
pulses ``*_in_crd`` once per cycle until the sender holds 8 credits on each channel, and
afterwards it returns one credit for each flit it releases. A credit may be used from the
cycle after its pulse. RSP, DAT and SNP flits are released as soon as they arrive. REQ
flits wait in an 8-entry buffer and are released one at a time, once decoded and once the
previous request has been taken by the arbiter or the error path. The arbiter keeps a
request waiting while its reply register is busy, and REQ credits then stop returning. A flit that arrives
while the sender holds no credit from the slice is dropped and logged (class
``NO_CREDIT``), and the sender's credit count is unchanged by it.

Outbound, the slice keeps a counter per channel of the credits the mesh has returned
(saturating at 15, zero after reset) and sends a flit only when the counter is nonzero.
The counters are the logic behind the three ``*_out_crd`` inputs, and they are reset by
``rst_n`` itself rather than by the internal reset (see `Reset and initialization`_). A
credit pulsed in any cycle in which ``rst_n`` is high is therefore counted, including the
first two cycles after it rises, so the mesh may return its outbound credits from the first
cycle after ``rst_n`` rises. A pulse while ``rst_n`` is low is ignored. For example, with
one credit per channel and every credit returned in the first cycle after reset, the slice
can send one flit on each channel as soon as initialization has finished.
The counter takes a credit in the cycle after its pulse, and a flit that the counter lets
go is on the port one cycle later, so a credit returned in cycle p carries a flit in cycle
p + 2 at the earliest. The counter is zero in cycle t - 1 exactly when every credit
returned before cycle t - 1 has been used by a flit on the port in cycle t - 1 or earlier.

Flit formats
------------

Fields are listed from bit 0 upward. Node IDs are 7 bits. Cores are nodes 0 to 31 and
I/O agents are nodes 32 to 39.

The home transaction ID (HTID, 9 bits) names the slice's side of a transaction. Bit 8 is
0 for a tracker, and then bits 7:6 hold the tracker's 2-bit generation and bits 5:0 the
tracker number. The generation advances each time the tracker frees, so a late response
to an earlier transaction is recognized as stale. The generation wraps after four frees,
so a tracker whose snoop went unanswered is kept out of use until the answer has come (see
`Tracker timeout`_). Bit 8 is 1 for a back-invalidation entry, with its generation in
bits 7:6 and its number in bits 2:0.

.. list-table:: REQ flit (81 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 4:0
     - opcode
     - Request opcode (see `Requests`_)
   * - 11:5
     - src
     - Requester node
   * - 18:12
     - tgt
     - Home node (not checked by the slice)
   * - 26:19
     - txnid
     - Requester transaction ID, returned in every response
   * - 28:27
     - qos
     - QoS class, 3 is highest
   * - 29
     - credited
     - Resent after a PCrdGrant
   * - 32:30
     - size
     - log2 of the byte count
   * - 80:33
     - addr
     - 48-bit physical address

.. list-table:: RSP flit (46 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - opcode
     - 1 SnpResp, 2 CompAck (inbound); 3 Comp, 4 CompDBIDResp, 5 DBIDResp, 6 RetryAck,
       7 PCrdGrant, 8 Declined (outbound)
   * - 10:4
     - src
     - Sender node
   * - 17:11
     - tgt
     - Receiver node
   * - 25:18
     - txnid
     - Requester transaction ID (outbound); unused inbound
   * - 34:26
     - htid
     - HTID: for CompDBIDResp and DBIDResp the ID to put in the data, for Comp the ID
       the CompAck must carry; inbound, the HTID being answered. A completion that no
       CompAck follows carries the tracker's HTID all the same (0 for an error
       completion), and the requester ignores it
   * - 37:35
     - resp
     - Cache state: 0 I, 1 SC, 2 UC, 3 UD, 4 SD. Granted state (Comp) or the snoopee's
       final state (SnpResp)
   * - 39:38
     - err
     - 0 OK, 1 EXOK, 2 EXFAIL, 3 DERR
   * - 40
     - fwd
     - SnpResp: data was forwarded to the requester
   * - 41
     - dhome
     - SnpResp: data was sent to the home
   * - 42
     - pdirty
     - SnpResp: dirtiness passed with the data
   * - 43
     - wbpend
     - SnpResp: the snoopee has a writeback of this line outstanding
   * - 45:44
     - qos
     - RetryAck and PCrdGrant: the QoS class of the credit

.. list-table:: SNP flit (84 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - opcode
     - 1 SnpSharedFwd, 2 SnpUniqueFwd, 3 SnpUnique, 4 SnpCleanShared, 5 SnpMakeInvalid,
       6 SnpOnce, 7 SnpCleanInvalid
   * - 10:4
     - src
     - This slice
   * - 17:11
     - tgt
     - Snooped core
   * - 26:18
     - htid
     - HTID to return in SnpResp and in data sent to the home or forwarded
   * - 68:27
     - line
     - PA[47:6]
   * - 75:69
     - fwd_node
     - Requester to forward to (forwarding snoops)
   * - 83:76
     - fwd_txnid
     - Requester's txnid to use in the forwarded CompData

.. list-table:: DAT flit (334 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - opcode
     - 1 CompData, 2 WrData (requester to home), 3 SnpData (snoopee to home)
   * - 9:3
     - src
     - Sender node
   * - 16:10
     - tgt
     - Receiver node
   * - 24:17
     - txnid
     - Requester transaction ID (CompData)
   * - 33:25
     - htid
     - HTID (CompData: the ID for the CompAck; WrData and SnpData: the home ID addressed).
       A CompData that no CompAck follows carries the tracker's HTID all the same (0 for
       an error completion), and the requester ignores it
   * - 36:34
     - resp
     - Granted state (CompData)
   * - 38:37
     - err
     - As in RSP
   * - 39
     - inval
     - WrData of a writeback that a crossing snoop cancelled; the home drops it
   * - 40
     - pdirty
     - SnpData: the data is dirty
   * - 41
     - beat
     - 0 for bytes 31:0 of the line, 1 for bytes 63:32
   * - 73:42
     - be
     - Byte enables
   * - 77:74
     - poison
     - One bit per 64-bit chunk of the beat
   * - 333:78
     - data
     - 256 data bits

Addresses
---------

Lines are 64 bytes. A line belongs to the slice whose index equals the XOR of the 5-bit
groups of PA[47:6], taken from bit 6 upward (the last group has two bits). Inside the
slice the line is named by PA[47:11]. The SF and the LLC each have 1,024 sets of 16 ways,
indexed by PA[20:11], or by its low SET_W bits in a reduced build (PA[16:11] at SET_W=6). A request whose address belongs to another slice is malformed.

Requests
--------

The table lists every request opcode, who may send it, and the messages that follow.
"Data" means two DAT beats. Every completion carries the request's txnid. An opcode
outside the table is malformed, and so is an allowed opcode from the wrong kind of node.

.. list-table::
   :header-rows: 1
   :widths: 6 18 9 17 50

   * - Code
     - Request
     - Sender
     - Size
     - Messages
   * - 0x00
     - ReadShared
     - core
     - 64 B
     - CompData (SC, or UC when no other copy exists), then CompAck
   * - 0x01
     - ReadUnique
     - core
     - 64 B
     - CompData (UC or UD), then CompAck
   * - 0x02
     - Upgrade
     - core
     - 64 B
     - Comp (UC or UD) if the requester is still listed, else CompData; then CompAck
   * - 0x03
     - WriteBackDirty
     - core
     - 64 B
     - CompDBIDResp, then the requester sends WrData
   * - 0x04
     - WriteBackClean
     - core
     - 64 B
     - CompDBIDResp, then WrData
   * - 0x05
     - Evict
     - core
     - 64 B
     - Comp
   * - 0x06
     - CleanShared
     - core, I/O
     - 64 B
     - Comp, after any dirty copy has reached memory
   * - 0x07
     - MakeInvalid
     - core, I/O
     - 64 B
     - Comp, after every copy is invalid
   * - 0x08
     - ReadNoSnp
     - I/O
     - 1 to 64 B, aligned
     - CompData (I), the whole line
   * - 0x09
     - WriteNoSnpFull
     - I/O
     - 64 B
     - CompDBIDResp, then WrData with every byte enabled
   * - 0x0A
     - WriteNoSnpPtl
     - I/O
     - 1 to 64 B, aligned
     - CompDBIDResp, then WrData (two beats; the byte enables mark the bytes written)
   * - 0x0B
     - ExclLoad
     - core
     - 64 B
     - As ReadShared, with err EXOK in the CompData
   * - 0x0C
     - ExclStore
     - core
     - 64 B
     - As Upgrade with err EXOK, or Comp with err EXFAIL; then CompAck
   * - 0x0D
     - PrefetchRead
     - core
     - 64 B
     - As ReadShared, or Declined
   * - 0x10 to 0x16
     - AtomicAdd, Swap, CAS, SMin, SMax, UMin, UMax
     - core, I/O
     - 4 or 8 B, aligned
     - DBIDResp, then one WrData beat, then one CompData beat with the old value

A size is log2 of the byte count and the address must be aligned to it. An atomic's
WrData beat (beat 0) carries the operand in its low bytes, and for compare-and-swap the
compare value in bytes 15:8 (or 11:8 for 32 bits). The CompData beat of an atomic has
resp I, err OK and beat 0. It carries the old value in its low bytes, zero elsewhere, and poison bit 0 set when the target
chunk was poisoned. Data of a ReadNoSnp and of a ReadShared always cover the whole line.

CompAck follows every CompData or Comp for ReadShared, ReadUnique, Upgrade, ExclLoad,
ExclStore and PrefetchRead, a failed ExclStore included, and it carries the htid of that
completion. The slice keeps the line's tracker until the CompAck arrives, so a later snoop
for the line cannot reach the requester ahead of its data.

The write responses are sent at different points. WriteBackDirty and WriteBackClean get
CompDBIDResp only after they have reached the head of their line's chain and passed the
directory, so a writeback never receives it while a back-invalidation of its line is in
progress. WriteNoSnpFull and WriteNoSnpPtl get CompDBIDResp, and atomics DBIDResp, as soon
as a tracker is allocated, while earlier requests to the line may still be running. The
slice takes their data while they wait. The CompDBIDResp of a WriteNoSnp is its
completion, and every request to the line accepted after it sees the written data.

The err field of a CompData or Comp sent by the slice for ExclLoad, or for an ExclStore that
succeeds, is EXOK. A snoop does not say that the request was exclusive, so a CompData that
a snoopee forwards for an ExclLoad carries err OK, and the monitor is set all the same. An
ExclStore is never served by forwarding.

Coherence
---------

Cores run MOESI. The resp field names the states SC (S), UC (E), UD (M) and SD (O). The
SF keeps, per line, a state (I, S, U or O), an owner and a 32-bit sharer vector. U means
one core holds the line in E or M and is the owner. O means the owner holds dirty data
and others may share it. The vector may list cores that no longer hold the line, because
silent loss is allowed on the home's side only in that direction: the SF is a superset of
the caches and never a subset.

The LLC is non-inclusive. A valid LLC copy, clean or dirty, means that no core holds the
line in E, M or O (UC, UD or SD), so at most one dirty copy ever exists and a dirty LLC
copy is the current data. The one exception is a back-invalidation whose silent owner sent
nothing. The owner goes back into the SF as owner beside an LLC copy with every chunk
poisoned, and its own copy, if it still has one, is the newer one (see ``BI_TIMEOUT`` in
`Errors, ECC and poison`_). A core in SD beside a clean LLC copy is not allowed. The clean
copy equals memory while the SD copy is newer, so the LLC would hold a stale line, and a
read that the slice serves from the LLC because the owner never answered its snoop would
return it. No flow creates the pair either. A WriteBackClean allocates only when no other
owner remains, and every other fill of the LLC (a WriteBackDirty, an I/O write, an atomic,
back-invalidation data, or dirty data from a snoopee that keeps no copy) follows the
removal of the writer or of every core copy.

Each SF entry also carries an unconfirmed mark in its state word. The mark says that the
entry may list a core that lost its copy on a snoop without the home hearing about it, so
that the core's own view of the line cannot be trusted. For example, a core in SC that
invalidates on a SnpUnique and answers after the tracker timeout stays listed, and a later
Upgrade from it must not be granted without data. The mark changes only as follows.

- A request whose snoop job ends with a core unanswered (closed by the tracker timeout,
  or with a fenced owner, see `Snoops and snoop responses`_) sets the mark, unless the
  entry frees.
- A back-invalidation whose timeout puts unanswered cores back into the SF sets the mark
  on the reinstalled entry.
- A request clears the mark when its snoop job includes every listed core other than the
  requester, or when no core other than the requester is listed, and every snoop of the
  job is answered. ReadNoSnp, CleanShared and an ExclStore that fails never clear it.
- The mark is cleared when the entry frees, and a new entry starts with it clear.

Every other request keeps the mark as it was. For example, a ReadShared that is served
from the LLC beside a listed sharer keeps it, and so does a writeback whose writer is not
the only listed core. While the mark is set, an Upgrade or ExclStore from a listed core is
handled as ReadUnique (see `Home decisions`_). An Upgrade from the only listed core of an
unconfirmed line is therefore served with data, its own dirty data when it is the owner
and sends some, else the LLC or memory copy, and the mark is then clear.

Home decisions
~~~~~~~~~~~~~~

For read requests the requester's own bit in the SF is ignored (a core that reads a line
does not hold it). "Others" are the listed cores other than the requester.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Request
     - Outcome
   * - ReadShared, ExclLoad, PrefetchRead
     - Owner in U or O other than the requester: SnpSharedFwd to the owner, which forwards
       CompData SC and keeps SD or SC. Other sharers and an LLC miss: SnpSharedFwd to the
       lowest-numbered other sharer. LLC hit otherwise: CompData SC from the LLC, and the
       LLC keeps the line. Nothing listed and LLC miss: CompData UC streamed from memory,
       and the requester becomes the owner. The requester is added to the sharers. After a
       forwarding snoop the line is O when the snoopee answered SD and S otherwise. When
       the snoopee does not forward, the slice sends the data itself. Data that comes home
       in full is granted SC, and dirty data is also written into the LLC dirty, also when
       the tracker timeout closes it in part or whole (see `Tracker timeout`_). Without
       data home, an LLC copy is granted SC. Otherwise the line is read from memory and
       granted UC, with the requester made the owner, when no other core remains listed,
       and SC otherwise. For example, when a core in M answers I with its dirty data home
       and no other core is listed, the requester gets SC, the line is S with the
       requester as its one sharer, and the LLC holds the data dirty.
   * - ReadUnique
     - The owner is the one other holder: SnpUniqueFwd to it, and it forwards CompData UC
       (UD if it held dirty data). Data that it also sends home is dropped. Otherwise
       every other holder gets SnpUnique, and the slice sends the CompData after every
       SnpResp is in, from data sent home (UD if dirty), else from the LLC (UD if the LLC
       copy was dirty, else UC), else from memory (UC). Data sent home or read from the LLC
       is also granted UD while a write of the line is in the write queue (see
       `Memory port`_). The LLC copy is dropped. The requester becomes the owner in U.
   * - Upgrade
     - Requester listed, other holders present: SnpMakeInvalid to every other holder, then
       Comp after every SnpResp. Requester listed alone: Comp at once. Comp grants UD if the
       line was O, the LLC copy was dirty or a write of the line is in the write queue (see
       `Memory port`_), else UC, and the LLC copy is dropped. Requester
       not listed (its copy was invalidated meanwhile): handled as ReadUnique, including
       SnpUniqueFwd. Requester listed and the line unconfirmed (see `Coherence`_): handled
       as ReadUnique with data, as for an unlisted requester, except that a requester that
       the SF lists as the owner (U or O) is snooped too, with SnpUnique, as an atomic's
       owner is. Its dirty data sent home is granted back UD. When it sends no data the
       LLC or memory copy is granted, and when it does not answer before the timeout its
       data counts as missing and the grant is poisoned (see `Tracker timeout`_). A
       requester that still holds the line in SC takes the CompData in place of its copy.
   * - ExclStore
     - The requester's exclusive monitor is set and holds the line when the request first
       passes the directory: as Upgrade, with err EXOK. When the requester is not listed,
       it is handled as ReadUnique except that the owner is never asked to forward, so the
       slice itself sends the CompData with EXOK. The same holds when the requester is
       listed and the line is unconfirmed, and a requester listed as owner is then
       snooped as in the Upgrade row. Otherwise Comp with err EXFAIL, resp SC if the
       requester is listed and I if not, and no change of state.
   * - WriteBackDirty
     - CompDBIDResp, then WrData. The writer is removed from the sharers. When it was the
       owner the line becomes S, and the entry is freed when nobody remains. The data is
       written into the LLC dirty, allocated on a miss. Data marked inval is dropped.
   * - WriteBackClean
     - As WriteBackDirty, but an LLC hit only refreshes replacement state and keeps the
       dirty bit, and on a miss the line is allocated clean only when no other owner
       remains.
   * - Evict
     - Comp, sent when the request passes the directory. The writer is removed as above.
   * - CleanShared
     - Owner in U or O: SnpCleanShared to it. Dirty data it sends home is written to
       memory, any LLC copy is dropped, and the owner stays listed (O if it answered SD,
       U if UC, S otherwise). A dirty LLC copy beside an owner that sends no dirty data,
       or with no owner at all, is written to memory and marked clean. The LLC can hold
       such a copy beside an owner after a failed CleanShared write (see `Memory port`_).
       Comp follows the AXI write response when something was written, and at once
       otherwise. Comp carries resp I. It carries err DERR when that write got an error
       response or the tracker timeout closed the wait for it, and also when the timeout
       closed the wait for some or all of the owner's dirty data or for its SnpResp (see
       `Tracker timeout`_). This holds for the write of the owner's data and for that of
       the dirty LLC line alike. When the write of the owner's data fails or its wait is
       closed by the timeout, and the owner answered and is still listed in U, the owner
       gets SnpUnique before the Comp (see `Memory port`_). An owner that never answered
       is not sent it, because it still owes a SnpResp with the tracker's htid. Its line
       is written to memory with every chunk poisoned instead (see `Tracker timeout`_).
       An owner whose SnpData the timeout closed is not sent it either, because it still
       owes the missing beats with that htid.
   * - MakeInvalid
     - Every listed core, the requester included, gets SnpMakeInvalid, then Comp. The LLC
       copy is dropped without a memory write, even when dirty.
   * - ReadNoSnp
     - Owner in U or O: SnpOnce to it, and dirty data it sends home is returned. Otherwise,
       or when the owner sends nothing, the LLC copy, else memory. No state changes, also
       when the owner answers I, and the LLC keeps the line. CompData resp I, always the
       whole line.
   * - WriteNoSnpFull, WriteNoSnpPtl
     - Every listed core gets SnpUnique. A full write, or a partial write merged over dirty
       data sent home, is written to the LLC dirty on a hit and to memory on a miss. A
       partial write with no dirty data home first fills its unwritten bytes from the LLC
       (hit) or from memory (miss) and then writes the whole line back to the same place.
   * - Atomics
     - Every listed core, the requester included, gets SnpUnique. With an owner the slice
       waits for the SnpResp and any dirty data, otherwise it reads the line from the LLC or
       memory at once and waits for every SnpResp before the ALU starts. The ALU runs on the line and CompData returns the old value. The
       line is written into the LLC dirty (allocated on a miss) when the operation wrote it
       or dirty data was promised home. A compare-and-swap that does not match, or a poisoned target
       chunk, writes nothing, and a line read from memory is then not allocated.

In every row that snoops except ReadNoSnp, a snoopee that answers with a state other than I, or with wbpend
set, or that never answers before the tracker timeout, stays listed, and the line is S
when no owner remains. An entry with nobody listed is freed.

When a writeback, clean writeback or Evict comes from a core the SF does not list, it is
a legal race only if a back-invalidation of that line was answered by that core with
wbpend set. The slice counts such answers per core. An answer counts when the
back-invalidation takes it, in its job or, from a silent owner, in the entry's data run
(see ``BI_TIMEOUT`` in `Errors, ECC and poison`_), because the core is then not put back
into the SF. A SnpResp that is dropped as a stray (``RSP_STRAY``) is not counted. The
request completes as usual, its data is dropped and the count is decreased. Without such a
count the request is a violation: it completes, its data is dropped, and it is logged
(class ``WB_UNLISTED``).

Snoops and snoop responses
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every snoop gets exactly one SnpResp from its target. Data sent to the home is two
SnpData beats with the snoop's htid. Data forwarded to a requester is two CompData beats
from the snoopee, with tgt = fwd_node, txnid = fwd_txnid, htid = the snoop's htid and
resp = the granted state. The requester then sends CompAck to the home with that htid.
A requester drops a forwarded CompData whose htid is that of a completion it has already
taken, because a snoopee can act on its snoop after the tracker timeout has completed the
read.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Snoop
     - Snoopee behavior
   * - SnpSharedFwd
     - Forwards SC. M goes to SD, O stays SD, E and S go to SC. A core without the line
       answers I with fwd clear, and the home then sends the data itself.
   * - SnpUniqueFwd
     - Forwards UC, or UD with pdirty set if it held dirty data, and goes to I.
   * - SnpUnique
     - Goes to I. Dirty data is sent home with dhome and pdirty set.
   * - SnpCleanShared
     - Dirty data is sent home with pdirty set. M goes to UC and O goes to SC.
   * - SnpMakeInvalid
     - Goes to I without data.
   * - SnpOnce
     - Dirty data is sent home with dhome set and pdirty clear. No state change.
   * - SnpCleanInvalid
     - Back-invalidation. Goes to I. Dirty data is sent home with pdirty set.

A core with a writeback of the line outstanding answers with wbpend set. If it still has
the data, it serves the snoop from its writeback buffer. When the snoop leaves it in I
(every snoop except SnpOnce), it later sends that writeback's data with inval set, even
if the snoop took no data. For example, a core in SD with WriteBackDirty pending that
receives SnpMakeInvalid for another core's Upgrade must not let its stale writeback fill
the LLC beside the new UD copy. Because a
dirty snoopee with a pending writeback will not keep the line in O, it also sends the
data home with pdirty set when it forwards, and the slice allocates that data dirty in
the LLC. A core whose Evict is pending answers I with wbpend set and no data. When a
forwarding snoop is answered without forwarding, the slice sends the data itself, from
data returned by a snoopee, from the LLC or from memory. When wbpend is set, the slice
keeps the core listed so that its crossing writeback finds itself listed.

Fenced snoopees
^^^^^^^^^^^^^^^

A core whose bit is set in the fence register is never sent a snoop, neither by a tracker
nor by a back-invalidation. This holds for jobs that started before the fence as well as
later ones. Only a snoop that the SNP egress register already holds when the bit is set
can still leave, and its answer is dropped with the core's other flits. In every job that
still waits for a fenced core, sent or not, the snoop engine answers for it within two
cycles of the fence bit being set, and a job that is built later answers for it at once.
A job that the tracker or back-invalidation timeout has already aborted is left as it is,
but a snoop of it to the fenced core that has not left yet is never sent, and the core
counts as one that did not answer. The answer depends on what the SF said about the core
when the job was built.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Fenced core
     - Counted as
   * - Sharer, or a core that the job does not name as owner
     - SnpResp I without data, without forwarding and with wbpend clear. The core leaves
       the entry as any core answering I does. A forwarding snoop to it counts as
       answered without forwarding, so the slice sends the data itself from the LLC or
       memory. The job ends as soon as every other core has answered.
   * - Owner (U or O) of a tracker job
     - A core that promised its data home and sent none. The job ends without waiting for
       the tracker timeout, the line buffer stops waiting for that data, and the
       missing-owner rule of the SnpResps row in `Tracker timeout`_ applies at once. A
       ReadShared, ExclLoad or PrefetchRead gets CompData with every poison bit set and
       puts the line into the LLC dirty with every chunk poisoned, a ReadUnique (or an
       Upgrade or ExclStore handled as one) is granted UD with every poison bit set, an
       atomic returns poison and writes its poisoned line into the LLC, and a CleanShared
       writes its poisoned line to memory. The core stays listed as a silent snoopee
       does, and the line is marked unconfirmed.
   * - Owner (U or O) of a back-invalidation
     - A core that promised its data home and whose data is dirty, whether the snoop
       engine answers for it or the job had already been aborted and ends with it
       unanswered. Its data never comes, so at the end of the entry's data run every chunk
       is filled with poison, the line goes into the LLC dirty, and ``UNCONTAINED`` is
       logged, with ``BI_TIMEOUT`` once for the job (see ``BI_TIMEOUT`` in
       `Errors, ECC and poison`_). The line therefore ends in the LLC with every chunk
       poisoned. When the snoop engine answered for the owner, it is not put back into the
       SF. When it was left unanswered beside other silent cores, it goes back as owner
       like any silent owner that sent nothing. A fenced owner alone left unanswered does
       not make the job end a timeout, and nothing is put back.

Each fenced owner counted this way is logged (``FENCED_OWNER``) with the core and the job,
one record per job, when the job ends. Data beats from a fenced core are dropped
before they reach a buffer (see the failed-node section), so a beat that was on its way
at the fence never completes such a line.

Ordering
--------

Requests to one line complete in the order in which the slice accepted them (a RetryAck
is not an acceptance). Between lines the order is free. The cases below are the ones in
which two requests or a request and an internal action meet on one line or resource.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Writeback crossing a snoop
     - The snoop is answered first with wbpend, the writeback is accepted later. Dirty
       data reaches the requester and the home with the snoop, and the writeback
       completes with its data marked inval and dropped. When that data never comes, the
       tracker timeout writes nothing either (see `Tracker timeout`_). An Evict that
       crosses a forwarding snoop gets no forwarding, so the slice supplies the data.
   * - Upgrade against Upgrade
     - The first accepted wins and gets Comp. Its SnpMakeInvalid removes the other copy,
       so the second is no longer listed and receives CompData as for ReadUnique.
   * - Exclusive pair against a write
     - Each of the 40 requesters has one monitor, which holds one line. ExclLoad sets the
       requester's monitor to its line. A read granted UC, ReadUnique, Upgrade, a successful
       ExclStore, WriteNoSnp, MakeInvalid and atomics to the line clear every monitor on
       it when they pass the directory (an ExclLoad granted UC sets its own again).
       ExclStore succeeds only if its monitor is still set when it passes the directory.
   * - Back-invalidation against a request from the victim core
     - A request for a line that is being back-invalidated waits until the
       back-invalidation has finished, and then sees the line as absent from the SF
       (and usually present in the LLC with the returned dirty data).
   * - I/O write against cached copies
     - Every listed copy is invalidated before the line is written, although the
       CompDBIDResp may leave earlier. A request to the line accepted after the write is
       served after both.
   * - Victim write against a later read or write
     - A memory read or write of a line with an earlier write to memory still waiting for
       its response waits for that response.
   * - Atomic to a line Modified in a core
     - The core is snooped with SnpUnique, its data comes home, and the atomic runs on it.

Retry and credit grants
-----------------------

Each QoS class c has a guaranteed share of the 64 trackers (``QOS_SHARE`` field c), and the
trackers beyond the sum of the shares form a shared pool. The pool holds 64 minus the sum of
the shares, but never fewer than one tracker. A tracker counts against its class from
acceptance, or from its PCrdGrant, until it frees, and a class that holds more trackers than
its share takes the difference from the pool. The grants owed in a class are its queued
retries and its overflow counts (see below). A grant that has been sent holds a tracker and
is no longer owed.

A request is accepted when a tracker is free and its class has room for it beyond the
grants owed. That is the case when the class holds fewer trackers than its share by more
than the grants owed in the class, or when the pool has more free trackers than the grants
owed in all classes together. Otherwise it gets RetryAck with its qos, and its requester is
owed one more grant in that class. A new request therefore never takes a tracker that an
owed grant could use, and it goes ahead of waiting retries only while there is room for
every one of them. For example, at the reset shares (8 per class and a pool of 32), suppose
class 1 holds 12 trackers, the classes together hold 20 trackers beyond their shares, and
5 grants are owed. A new class 1 request is accepted, because the pool has 12 free trackers.
With 12 grants owed it would get RetryAck. When the shares add up to 63 or more, a class
with share 0 is served only from the one pool tracker, and a class below its share may wait
for trackers of other classes to free.

Retries are recorded in two places. A queue holds up to 128 retries of all classes, one
entry per RetryAck, in the order they were sent. A RetryAck joins the back of the queue when
the queue has room and no overflow count is nonzero in any class. Otherwise it adds one to
the overflow count of its requester in its class. A requester has one request outstanding
per txnid, so an overflow count never exceeds 256, and a RetryAck that would take it past
256 is not counted. Recording a retry never makes the REQ path wait. Because no retry joins
the queue while any overflow remains, every queued retry is older than every retry in
overflow.

A class has room when it is below its share or the pool has room. When a tracker is free
and a class with owed grants has room, the slice sends PCrdGrant with that class and holds a
tracker for it. Each class keeps an aging count, which goes up by one for every grant to
another class sent in a cycle in which the class is owed a grant and has room. The count
saturates at 255 and restarts from 0 only when the class is owed no grant at all, so a grant
to the class itself leaves it as it is. A class has aged while its count is at least
``QOS_AGING``, which is never below 1, because a write of 0 stores 1. While any class with
room has a queued retry, the grant goes to one of them, as follows.

* If a class with room and a queued retry has aged, the oldest queued retry of all such aged
  classes is granted.
* Otherwise the oldest queued retry of the highest class with room is granted.

The higher classes therefore go first while retries wait briefly, and under sustained load
every class ages and retries are granted in the order they were sent. While a queued retry
waits and its class has room, at most ``QOS_AGING`` grants go to retries sent after it. For
example, with ``QOS_AGING`` at 1, suppose a class 0 retry A is queued, then class 3 retries B
and C, and both classes have room. The first grant goes to B, which ages class 0, so the
second goes to A although C is of a higher class, and the third to C.

When no class with room has a queued retry, the overflow is served. The classes with room
and overflow take turns, from the class below the one last served from overflow and counting
downward, wrapping from class 0 to class 3. After reset the turns start at class 3. Within a
class the PCrdGrant goes round robin by node to a requester with a nonzero overflow count,
taking one from it: the first such requester after the one that the class granted from
overflow last, counting upward and wrapping from node 39 to node 0. After reset the count
starts from node 0. For example, if requesters 3, 9 and 20 of class 1 each have an overflow
count of 2, and the last overflow grant of class 1 went to node 9, the next six overflow
grants of class 1 go to 20, 3, 9, 20, 3 and 9.

At most 32 grants are outstanding, and a grant and a new acceptance in one cycle need two
free trackers. The response register carries one RetryAck, Declined or PCrdGrant per
cycle. A request that needs RetryAck or Declined takes it ahead of a grant, which is then
sent in the next cycle. A grant that has waited a cycle goes first, and the request waits
for the next cycle instead.

The arbiter takes up a new value of ``QOS_SHARE`` or ``QOS_AGING`` one cycle after the
register holds it. In the first cycle in which the register holds the new value, grants
still follow the old shares, pool size and ``QOS_AGING``. In the first cycle that uses a
changed value the aging count of every class is 0, and the bound starts again. Counted from
that cycle, at most the new ``QOS_AGING`` grants go to retries sent after a queued retry
while its class has room, and the grants sent before it count only against the bound of the
old values. A write that stores the value already held changes nothing. The counts restart
because grants already sent cannot be undone when ``QOS_AGING`` is lowered. For example, if
``QOS_AGING`` is lowered from 8 to 1 while a class 0 retry has been passed over seven times,
at most one further grant goes to a younger retry before it while class 0 has room.

Because no retry joins the queue while overflow remains, the queue drains before the
overflow is served, and every retried request is granted in bounded time. While no more than
128 retried requests wait at once, the overflow stays empty and every grant follows the
order above.

No register setting can keep a requester waiting without bound. The shares only decide
which class a freed tracker goes to, and the pool keeps at least one tracker, so a class
that waits for room gets it once a tracker frees, and trackers free within the completion
bound. The grant order above then serves the class, and its queue and overflow serve each
requester in turn. ``PF_THRESH`` only chooses between acceptance and Declined, which is a
final answer, so any value is safe (above 64 it declines every PrefetchRead without a live
grant). The tracker and back-invalidation timeouts only end waits, and every value of their
fields gives a finite limit.

RetryAck, PCrdGrant and Declined carry the class in qos and htid 0. RetryAck and Declined
carry the request's txnid, and PCrdGrant carries txnid 0. In every outbound RSP flit a
field that the message does not use is 0.

The requester resends one of its retried requests of that class with the credited bit set.
A credited request from a requester holding a live grant of its class is always accepted,
into the held tracker. A credited request that is malformed gets its error completion and
leaves the grant for a later resend. The grants of one requester and class are interchangeable, and a
credited request uses the one whose PCrdGrant left the slice first. A grant that is not used
within ``GRANT_RECLAIM`` cycles after its PCrdGrant left the slice is reclaimed and logged
(``GRANT_RECLAIM``), and its tracker is freed. ``GRANT_RECLAIM`` is never below 256 cycles,
because a write of less stores 0x100. A grant is reclaimed by the value in force when its
PCrdGrant left. A requester that resends within that time after each
PCrdGrant always finds a grant, however many grants of the class it holds at once, while
one that is reclaimed would lose it again on every retry. For example, a core that holds
five grants of class 3 and resends one request 20 cycles after each PCrdGrant never has a
grant reclaimed, because the n-th credited request uses the n-th grant.

A credited request arrives in the cycle in which its flit is taken at the REQ port with a
link credit. A PCrdGrant leaves the slice in the cycle in which it is valid on the RSP
port, and a grant whose PCrdGrant left in cycle L is live from cycle L + 1. A grant whose
PCrdGrant still waits in egress is not live yet, so a credited request that reaches the
arbiter before then cannot use it. A credited request takes its grant when it leaves the
REQ buffer for the arbiter, not when it arrives. A resend that arrived while its requester
held no live grant of the class therefore uses a grant that leaves while it waits.

An unused grant is reclaimed in cycle L + ``GRANT_RECLAIM`` + 3, or one cycle later for
every cycle from then on in which it is held back. It is held back in a cycle in which any
of the following holds.

* A credited request of its requester and class is waiting. A request waits from the third
  cycle after it arrives until the cycle after the slice accepts, retries or declines it,
  or until the second cycle after the slice drops it as malformed.
* The slice decides a credited request that finds no live grant (a late grant).
* Another grant is reclaimed (one per cycle).

Until the cycle of its reclaim the grant stays live, and a credited request that reaches the
arbiter meanwhile uses it as usual. A credited request that arrives at least 3 cycles
before that cycle therefore finds the grant, however long it then waits in the REQ buffer.
This covers every request that arrives by cycle L + ``GRANT_RECLAIM``. For example, with
``GRANT_RECLAIM`` at 0x100 and a PCrdGrant on the RSP port in cycle 1,000, the grant is
reclaimed in cycle 1,259 when nothing holds it back. A resend that arrives in cycle 1,200
and waits 300 cycles in the REQ buffer is still accepted into the held tracker. If the
requester holds an older grant of the class and its resend arrives in cycle 1,250 and is
accepted in cycle 1,262 into the older grant, the newer grant is held back from cycle 1,259
to 1,263 and is reclaimed in cycle 1,264, unless a late grant or another reclaim takes that
cycle. A credited request that finds no live grant is handled as a new request and logged
(``LATE_GRANT``).

A PrefetchRead without a live grant is answered Declined, which is final, when fewer than
``PF_THRESH`` trackers are free (trackers held for grants do not count as free). No
request is accepted before array initialization has finished.

Tracker timeout
---------------

A tracker that waits on an outside agent is closed by its timeout. The waits that count
are the SnpResps of its snoops, data into its buffer (WrData or SnpData), a memory read, a
memory write response and a CompAck. A wait opens only when the slice's message that it
answers has left the slice.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Wait
     - Opens when
   * - SnpResps and SnpData
     - The last snoop of the job is picked for the SNP egress register. Time that its
       snoops spend waiting for SNP credit or for their turn does not count
   * - WrData
     - Egress takes the CompDBIDResp of a writeback or I/O write, or the DBIDResp of an
       atomic
   * - Memory read or write response
     - The directory decides the read or the write
   * - CompAck
     - Egress takes the tracker's Comp or the last beat of its CompData, and the tracker has
       no pass left to make. A read whose data a snoopee forwarded opens it after the pass
       that follows the snoop

While the tracker's own Comp, CompDBIDResp, DBIDResp or CompData has been decided but egress
has not taken it yet (it waits for link credit, mostly), or a snoop of its job has not been
picked yet, the tracker waits on nothing outside.

A prescaler ticks once every ``tick_div`` cycles of ``TRK_TIMEOUT`` (0 acts as 1). Each
tracker counts ticks while one of its waits is open, and its count restarts at every answer
it gets and whenever no wait is open. The answers are the following, each heard in the
cycle given.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Answer
     - Heard by the tracker
   * - SnpResp, WrData or SnpData beat
     - In the cycle after it is at the port. It does not restart the count, but a timeout
       does not act in that cycle or in the 8 cycles after it, so that the report below
       can still cancel it
   * - Snoop job complete
     - When the snoop engine reports the job
   * - Data complete
     - When the line buffer reports both beats (one for an atomic) written
   * - Memory read streamed to the requester
     - In the cycle after its last beat is taken from R
   * - Memory read into the buffer
     - When both beats are in the buffer
   * - Memory write response
     - In the cycle after the B response is taken at the AXI port
   * - CompData sent
     - When egress takes the last beat, a cycle before the beat is at the port
   * - Comp, CompDBIDResp or DBIDResp sent
     - In the cycle after egress takes it
   * - CompAck
     - In the cycle after it is taken at the RSP port

The timeout fires on the ``limit``-th tick (0 acts as 1), so between (limit - 1) x
tick_div + 1 and limit x tick_div cycles after the last answer. Each tick is counted against
the value in force, so a limit lowered below a wait's count ends the wait at its next tick.
An answer that the tracker hears before the timeout acts cancels it. A streamed memory read is therefore either complete or
closed, never both. An R beat taken before the cycle in which the timeout acts is heard in
time or reaches the requester, and one taken in that cycle or later is late. In the same way
a B response taken before that cycle is heard in time, and a later one only completes the
write. A SnpResp, WrData or SnpData flit that is at the port before that cycle holds the
timeout off for those 8 cycles, which cover its report unless many other job reports or
beats are queued ahead of it, and one that arrives in that cycle or later is a stray
(``RSP_STRAY``, ``DAT_STRAY``). Once the timeout is due, a flit can renew the hold
only once, so a stream of flits with the tracker's htid holds it off for at most 16 cycles.

For example, with ``TRK_TIMEOUT`` at limit 2 and ``tick_div`` 64, an I/O write whose WrData
reaches the port in cycle 100, a cycle before its timeout would act, has its line written
unpoisoned and no ``TRK_TIMEOUT``, because the data report that follows a few cycles later
restarts the count. Had the beats come in cycle 101, both would be strays and the line
would be written with every chunk poisoned.

A timeout closes everything outstanding at once and is logged (``TRK_TIMEOUT``) with the
request's address, the requester and the tracker. The count then restarts, so each later
wait gets its own limit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Outstanding
     - Closed as
   * - SnpResps
     - The snoop job is aborted. Snoops of it that have not left yet (waiting for SNP
       credit or for their turn) are still sent, and the job ends once the last of them
       has been picked for the SNP egress register. Nothing of the aborted job counts as
       an outside wait. Every core that has not answered
       stays listed, a core that answers after the abort included. When the SF
       listed one of them as the owner (U or O) and its SnpData is missing too, that core
       may hold the only current copy, and its data counts as promised home and missing
       (next row). A ReadShared, ExclLoad or PrefetchRead then also puts the line into
       the LLC dirty with every chunk poisoned, a ReadUnique is granted UD, an atomic
       still writes its poisoned line into the LLC, a CleanShared writes its poisoned line
       to memory, and a ReadNoSnp or CleanShared leaves the SF entry as it was. A CleanShared
       whose memory write then fails also puts its poisoned line into the LLC dirty (see
       `Memory port`_). When
       no silent core was the owner, the LLC or memory copy is used as if no data had been
       promised. An owner that answered with dhome clear is not silent, also when another
       core's silence ends the job, and it owes no data (see `Owing`_)
   * - WrData, SnpData
     - The data is missing. A read sends CompData with data 0 and every poison bit set.
       Such a CompData carries err OK (EXOK for ExclLoad), and its poison bits carry the
       error.
       An atomic returns one CompData beat of that form, and one whose WrData is missing
       writes nothing. A ReadShared, ExclLoad, PrefetchRead or atomic whose snoopee
       promised dirty data home (dhome and pdirty set) puts the line into the LLC dirty,
       the beats that came with their data and every missing chunk poisoned, because the
       snoopee has given up its dirty copy. For example, when the owner answers the
       SnpSharedFwd of a ReadShared with I, dhome and pdirty and only its first SnpData beat
       comes, the requester gets CompData SC with every poison bit set, and the LLC holds
       that beat and chunks 4 to 7 poisoned, dirty. An I/O write
       writes the line with every missing chunk poisoned, and so does a WriteBackDirty
       whose writer the SF lists as the owner (U or O). Any other writeback writes
       nothing. Its writer has either answered a snoop with wbpend, so its data would
       have come with inval set, or written back a clean copy, and in both cases memory,
       the LLC or another core holds the line. For example, a core whose WriteBackDirty
       crossed the SnpUniqueFwd of another core's ReadUnique is listed beside the new UD
       owner, and the LLC is left as it was when its WrData never comes. Every writeback
       still removes its writer from the SF. A CleanShared whose owner answered with
       dirty data promised home writes the line to memory like an I/O write, the beats that
       came with their data and every missing chunk poisoned, because the owner now holds
       the line clean and memory would otherwise keep an older copy without poison. Its
       Comp follows the write response and carries DERR. For example, when the owner sends
       only its first SnpData beat, memory gets that beat and chunks 4 to 7 poisoned. A
       CleanShared whose owner never answered writes the line to memory with every chunk
       poisoned in the same way, and its Comp follows the write response with DERR. The
       owner keeps its copy and stays listed. It may have cleaned it on the late snoop
       and may then drop it silently, which would otherwise leave memory's older copy
       without poison. If that write fails, the CleanShared puts the same poisoned line
       into the LLC dirty (see `Memory port`_). SnpData counts as missing only when a
       snoopee promised it home, or under the owner rule of the row above
   * - Memory read streamed to the requester
     - CompData with data 0 and every poison bit set for each beat that R had not given
       the slice before the timeout acted. A beat taken from R earlier still goes to the
       requester, also when it waits for DAT credit, and it is never replaced or sent
       twice. So when the timeout falls between the two beats the requester gets memory's
       beat 0 and then a zero beat 1 with every poison bit set. The AXI read keeps its slot
       until RLAST, and its late beats are dropped and logged (``AXI_LATE``). A read granted UC that is still
       held behind a write of its line gets no data from memory, so its CompData carries
       UD and the requester takes the line as if it had been served from the failed
       write (see `Memory port`_)
   * - Memory read into the buffer
     - As missing data. A partial write writes the line with its own bytes, and every
       chunk that it does not cover completely is poisoned
   * - Memory write response
     - The tracker stops waiting, and the write counts as failed. The write itself
       completes on AXI. A CleanShared then takes its line back from the owner it left in
       U, as after an error response (see `Memory port`_), and its Comp carries DERR
   * - CompAck
     - The tracker frees and the next request of the line's chain goes ahead. A timeout
       that comes before the CompAck wait is open leaves it, because the requester still
       expects its data or its Comp, and the CompAck is still awaited

For example, with ``TRK_TIMEOUT`` at limit 2 and ``tick_div`` 64, take a ReadShared served
from memory whose CompData waits 300 cycles for DAT credit. Its memory read is complete when
R gives the last beat, and nothing counts while the CompData waits. Its CompAck wait opens
when egress takes the last beat, so the CompAck that follows is awaited, and the tracker
keeps the line until it comes.

A core that was sent a snoop and had not answered when the timeout aborted the job still
owes a SnpResp with the tracker's htid, and the tracker's generation comes round again
after four frees. The slice therefore never sends a snoop with a tracker htid to a core
that may still owe a SnpResp with that htid. A core that has answered, late or not, is
never sent a second snoop of the same job. A tracker that a node owes a SnpResp or data
frees as usual but is not given out again until the debt is paid or the node is fenced
(see `Failed nodes`_). The late SnpResp is a stray (``RSP_STRAY``), and SnpData or WrData
beats with the old htid are dropped as strays (``DAT_STRAY``), because no buffer is armed
for that generation.

Failed nodes
------------

A timeout ends a wait, but the node that was silent may still answer later, and until it
does the slice keeps what the late answer could hit out of use. A node that stays silent
far longer than any legal answer takes is fenced. From then on the slice ignores its
answers, refuses its requests and stops waiting for it, so no tracker, generation, credit
or buffer is held for good by a node that never answers.

Owing
~~~~~

When a timeout ends a wait, each node that has not sent what the wait was for owes it from
then on. There are three kinds of debt:

* A core that was sent a snoop of the job and has not answered owes its SnpResp.
* The expected sender of SnpData (see `Malformed and unexpected input`_) owes the beats it
  has not sent when it promised data home (dhome set in its SnpResp), or when it is the
  silent owner under the owner rule of `Tracker timeout`_ or of a back-invalidation (see
  ``BI_TIMEOUT`` in `Errors, ECC and poison`_). A sender whose SnpResp came with dhome
  clear owes no data, whether the job ended normally or by a tracker or back-invalidation
  timeout while another core was silent. A silent owner that later pays its SnpResp debt
  with dhome clear owes no data from then. The SnpResp and SnpData of a silent
  back-invalidation owner that arrive in the entry's data run are taken and are not strays.
* The requester of a write or an atomic owes the WrData beats it has not sent (two beats,
  or one for an atomic).

A back-invalidation of a line whose SF state word was lost names no owner, so it leaves a
data debt only when one beat has come, and the core that sent it owes the other.

A debt starts in the cycle in which the timeout acts, and it covers what has not come
before that cycle. A SnpResp debt is paid by a SnpResp with the owed htid from that core. A
data debt is paid when every owed beat (by its beat field) has come from that node with the
owed htid. Every such flit that is at the port in the cycle in which the timeout acts or
later pays, including one that comes while the slice is still closing the wait. So a late
answer is either heard before the timeout acts or pays the debt, and it is never lost
between the two. The late flits are still strays and are dropped and logged like any other
(``RSP_STRAY``, ``DAT_STRAY``). A debt starts at a timeout, so it never starts before the
snoop or the DBID response that it answers. For a back-invalidation data run the timeout
acts when the entry closes its buffer, and a beat that comes before that is taken into the
buffer.

For example, with ``TRK_TIMEOUT`` at limit 2 and ``tick_div`` 64, an I/O agent whose
WriteNoSnpFull has timed out sends its two WrData beats so that they reach the port in the
cycle after the timeout acts and in the cycle after that. Both beats are strays and the
line is written with every chunk poisoned, but the agent owes nothing afterwards and its
fence clock never starts.

A tracker stays out of reuse while any node owes it anything, data included. It frees as
usual, and it is not given out again by acceptance or by PCrdGrant until every debt on it
is paid or cancelled. Until then it counts against its QoS class and does not count as
free for ``PF_THRESH``. A back-invalidation generation follows the rule of `Completion
bound`_ for SnpResps, and a core that owes it data counts as owing it. So a beat that comes
after the data run is always dropped as stale and can never be taken by a reused generation.

For example, core 3 owns line X in M and is sent SnpUnique for an atomic. It answers
SnpResp I with dhome set in time but its SnpData never comes. The tracker timeout closes
the wait with poison, the tracker frees, and core 3 owes the SnpData. The tracker stays
out of reuse even after four more frees of other trackers, until both beats with the old
htid arrive from core 3 or core 3 is fenced.

Fence limit
~~~~~~~~~~~

Each node has a fence clock. It starts when the node goes from owing nothing to owing
something, runs while the node owes anything, and stops and clears once the node has owed
nothing for four cycles in a row. A SnpResp debt starts when the timeout aborts the job.
For a snoop that the aborted job sends after the abort, it starts when the snoop is picked
for the SNP egress register. A debt starts only after a full tracker or back-invalidation
timeout, so the node always has at least the timeout and the fence limit after its snoop
or DBID response left the slice. The clock counts ticks of a fixed prescaler that ticks once every 256 cycles,
and it takes its limit L from ``FENCE_LIMIT`` when it starts. A write of ``FENCE_LIMIT``
therefore changes only the clocks that start after it. A node that still owes on the L-th
tick of its clock is fenced. Its bit is set between (L - 1) x 256 + 1 and L x 256 + 8 cycles
after it starts to owe, because the debts reach the clock through a few registers.

L is never below 64, because a write of less stores 64. The smallest fence time is then
16,129 cycles, which is far above any legal answer time and still short enough for a
simulation. With the reset value of 1,024 a node is fenced between 261,889 and 262,152
cycles after it starts to owe.

A node that pays its debts before its clock runs out is not fenced, and it owes nothing
afterwards. One that pays its last debt less than four cycles before the L-th tick can
still be fenced. Note that the clock keeps running while the node owes anything, so a node that
keeps running up new debts as it pays old ones is fenced once it has owed something for L
ticks without a break.

The fence
~~~~~~~~~

A fenced node gets its bit set in ``FENCE_CORES`` (cores 0 to 31) or ``FENCE_IO`` (I/O
agents 32 to 39), and the bit stays set until the slice is reset. The fence is logged as
``UNCONTAINED`` with the node and info 0x8000, and it raises ``irq`` when that class is
enabled. The node's cache contents are outside coherence from then on, which the log
record tells software. When several clocks run out in one cycle, the nodes are fenced one
per cycle, lowest node first.

Within 4 cycles of the bit being set, every hold on the node ends:

* every SnpResp and data debt of the node is cancelled, on trackers and on
  back-invalidation generations, so a tracker that only this node held goes back to the
  arbiter and a generation that only this node owed can be used again;
* the node's clock stops and clears.

The clear is a compare of the fenced node against the debtor of every tracker and
back-invalidation generation, done in one cycle. Waits that are still open on the node close at their tracker or
back-invalidation timeout as before, because the node's later answers are dropped, and
the passes that follow are queued as usual.

After the fence the slice treats the node as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input from a fenced node
     - Outcome
   * - RSP or DAT flit
     - Dropped before decode, its link credit returned, logged (``FENCED``)
   * - REQ flit
     - Error completion as for a malformed request, without touching the line or a
       tracker, logged (``FENCED``)
   * - Its request already in a tracker
     - Ends at its next pass with the error completion of a malformed request (htid 0),
       also when the request still waits in its line's chain. The pass
       sends no snoop and grants nothing, and it leaves the SF, the LLC and memory as they
       were. Data that the request wrote into its buffer is dropped. A request that has
       made its last pass completes as it would have, and a CleanShared that has made its
       lookup pass runs on (see below)

A pass counts as the request's next pass when the node's bit is set before the pass
leaves the second stage of the directory pipeline, a cycle before the decision. A pass
that is further on runs as usual. The fenced pass does not wait for a CompAck, and the
tracker then frees as after any error completion.

The cases below keep something that the table above would drop. In each of them the
SF is still not written.

* A completion that has already left is not sent again. This is the CompDBIDResp of a
  writeback after its first pass and of a WriteNoSnpFull or WriteNoSnpPtl, the CompData
  of an atomic at its final pass, and the CompData that a snooped core forwarded to a
  ReadShared, ExclLoad, PrefetchRead or ReadUnique. Such a pass sends nothing.
* When the snoop job of a read other than ReadNoSnp, of an Upgrade or of an ExclStore
  brought an owner's dirty line home, or the line counts as missing from a silent or
  fenced owner, the pass writes the buffer into the LLC dirty. The owner gave its copy
  up to the snoop, so the buffer holds the only current data.
* When the job forwarded an owner's dirty line to the fenced requester (SnpResp with fwd
  and pdirty, the owner no longer listed as owner by its answer, no data home), the only
  current copy is in a cache outside coherence. The pass puts the line into the LLC
  dirty with every chunk poisoned.
* When the snoop job of a WriteNoSnpFull, WriteNoSnpPtl or atomic brought an owner's
  dirty line home, or the line counts as missing from a silent or fenced owner, the
  buffer may also hold the fenced node's own bytes. The pass puts the line into the LLC
  dirty with every chunk poisoned.

A CleanShared whose lookup pass has sent its SnpCleanShared runs its later passes as if
its requester were not fenced. These passes only record the owner's answer, write the
owner's data or the poisoned line to memory and, after a failed write, take the line back
from the owner or put the poisoned line into the LLC (see `Memory port`_). The fenced node
gets nothing from them. Cutting them short would leave an owner listed in U with a clean
copy beside a failed write, and the restore pass would yield to it. Only the Comp differs,
which is the error completion (DERR, htid 0) and follows the write response or the answer
to the recall.

For example, core 4 sends ReadUnique for line X, which core 9 holds in M. The first pass
sends SnpUnique to core 9, and core 4 is fenced before the SnpResp comes. Core 9 answers
with its dirty data, and the second pass of core 4's request returns the error CompData,
puts the line into the LLC dirty and leaves the SF as the first pass wrote it.

The checks of `Malformed and unexpected input`_ still come first for a flit without a
credit and a flit from a node above 39. A REQ from a fenced node is logged ``FENCED``
whatever its other faults, and its error completion follows its opcode as for any
malformed request. A retried request of a fenced node may still receive PCrdGrant. Its
credited resend gets the error completion, and a grant it leaves unused is reclaimed as
usual.

No snoop or back-invalidation goes to a fenced core, and the snoop engine's treatment of a
fenced core in jobs that are running at the fence or start later is given in `Snoops and
snoop responses`_.

Completion bound
----------------

The slice serializes requests to one line, so the time a request takes depends on its
place in the line's chain. It first waits for every earlier request to the line to hand
the line on, and then takes one step of its own, which ends when it hands the line on in
turn. An atomic whose successor is also an atomic hands the line on before its CompData
leaves, and that CompData then leaves within the completion term of the step, while the
successor holds its own CompData until it has. With memory answering every AXI request
and the mesh returning link credits, every accepted request sends its last message to the
requester within A + (n + 1) x S cycles of its REQ flit reaching the slice, where

   S = 5 x T x D + 2 x (2 x B x D + 32 + F) + W + 6,057

Here n is the number of earlier accepted requests to the same line still in the slice when
the REQ flit arrives, T the ``TRK_TIMEOUT`` limit and D its tick divider, each counted as
1 when it is 0, and B the ``BI_TIMEOUT`` limit. F is 256 x L + 48, where L is the largest
``FENCE_LIMIT`` value that a node's fence clock took during the request (see `Failed
nodes`_), and F is 0 for a request during which no node owed anything. W is the longest
time memory takes to answer a write, from AWVALID to its B, and A is 10. A cycle in which
the slice holds no credit on one of its outbound channels is not counted, because a completion that waits for
a credit waits for the mesh. The last message is the last CompData beat, the Comp, or the
CompDBIDResp of a writeback or I/O write. A read whose data a snoopee forwards completes
with that snoopee's SnpResp.

Each term comes from the latencies in this document and in the architecture document.

.. list-table::
   :header-rows: 1
   :widths: 20 22 58

   * - Term
     - Cycles
     - Where it comes from
   * - Acceptance
     - A = 3 + 7
     - The REQ flit is accepted 3 cycles after it arrives (latency budget), and up to 7
       requests ahead of it in the REQ buffer are released one per cycle
   * - Outside waits
     - 5 x (T x D + 16)
     - A wait on an outside agent ends at most T x D + 16 cycles after the tracker's last
       answer, when the timeout closes it after any hold by flits with the tracker's htid.
       It counts only while it is open, from the
       cycle the message that it answers has left (see `Tracker timeout`_). At most five such waits follow one another in a
       step. A CleanShared that recalls its owner (see `Memory port`_) waits for the
       SnpResp, the SnpData and the write response, and then for the SnpResp and SnpData of
       the recall. A partial write waits for its WrData, the SnpResps, a memory read or
       SnpData, and the write response. A read waits for the SnpResps, SnpData or memory,
       and the CompAck
   * - Back-invalidations
     - 2 x (2 x B x D + 32 + F)
     - The lookup pass can wait for a back-invalidation of its own line and then for an
       entry of a full buffer. An entry's timer runs once for its SnpResps and, restarted when
       the snoop job ends, once more for data promised home, B x D cycles each, and the entry frees at most 32 cycles later.
       A free entry whose generations are all owed becomes usable within F cycles, when
       the owing cores pay or are fenced (a fence comes at most 8 cycles after the clock runs
       out, and up to 40 nodes are fenced one per cycle)
   * - Snoop sends
     - 72 x 33 = 2376
     - The snoops of all jobs leave through one round-robin pick over the 72 job slots, so
       the last snoop of a job with k targets is picked within 72 x k cycles, and a step
       runs at most one job of up to 32 targets and the recall of one core
   * - Write queue
     - W
     - A pass that finds fewer than two write-queue slots free replays until memory
       answers a write
   * - Directory passes
     - 4 x (734 + 4 + 31) = 3,076
     - Up to four passes (lookup, commit, final, and the refetch of a clean line with a bad
       chunk). Each waits in P0 for at most 734 cycles (see below), then takes P1 to P4
       (4). After a replay it backs off at most 31 cycles once the resource it waited for
       is free
   * - LLC data read
     - 32 x 12 + 7 + 4 = 395
     - A line read holds its bank for 2 cycles and can queue behind a read of every other
       tracker. Reads into the line buffers, and reads queued behind them in a bank, can
       be held for a waiting memory return or ALU result (see `Line buffer writes`_) in at
       most 7 of every 12 cycles, and at least two of the 64 reads start in every 12
       cycles. The bank port register, the read and SECDED then take 4 cycles
   * - Completion
     - 63 x 2 + 2 + 2 = 130
     - DAT egress sends one flit per cycle, so a CompData can wait behind two beats of
       every other tracker, then sends its own two, with one cycle each to build the flit
       and in the egress register

The last three rows add up to 3,601, which with 80 from the outside waits and 2,376 from
the snoop sends gives the 6,057 of the formula.

The P0 wait follows from the issue order of the architecture document. In every cycle
that a ready pass does not issue, either another op issues ahead of it or the set
interlock holds it. The interlock holds an op while an op of its set is in P1 to P4, so
an op of the same set that issues ahead of the pass costs it 5 cycles, its own and 4 held
ones, and an op of the set issued just before the pass became ready holds it for up to 4
cycles. The ops that can issue ahead of a waiting pass are:

* each of the other 63 trackers once, either from the pool, which then keeps it behind the
  waiting pass, or through the successor port, which carries only the first pass after a
  hand-over
* each of the other 63 trackers once more through the atomic port, which carries only the
  final pass of an atomic
* one pass of each of the 8 back-invalidation entries
* scrub passes that have waited 63 cycles, which come at most once in 64 cycles, so 12 in
  a wait of 734 cycles

That makes 146 ops, and with all of them in the set of the pass the wait is 5 x 146 + 4 =
734 cycles. For example, 32 trackers of one set that become ready together issue 5 cycles
apart, so the last of them waits about 31 x 5 = 155 cycles (``unit_p0`` measures 154). The
count takes one request per tracker, one pass per back-invalidation entry and no B-error
restore pass. A tracker that frees during the wait and comes back
through a port with a new request, a further reinstall pass of an entry whose set was
pinned, and a restore pass also go ahead of the pool, and each adds up to 5 cycles.

The bound assumes that a pass which replays for a resource (a free way in a set whose ways
are all pinned, an entry of the back-invalidation buffer, write-queue slots, a data-array
queue) gets it once it is free and its backoff has run, so it says nothing about a set
whose ways stay pinned for good.

Nor does the bound cover a full set whose back-invalidations keep timing out while their
cores answer late but within their fence limit. The reinstall after a timeout needs a way,
so in a full set it evicts another line, whose back-invalidation can time out in turn.
While the holders of the set's lines answer too late, the set keeps cycling lines through
the buffer, every request that meets a pending reinstall at the directory replays, and
once every entry of the buffer cycles lines of that set, every request that needs an entry
replays too. A core that never answers ends this within F cycles of its first debt,
because once it is fenced it is no longer snooped. A core that keeps answering late
without ever owing for L ticks in a row can sustain it, and then neither wait has a bound.

A back-invalidation job starts in the cycle in which the snoop engine takes it from its
entry, and the entry's timer counts prescaler ticks from the next cycle on. The time the
entry waits for the snoop engine before that is not counted. The job times out on the B-th
tick after it starts, so between (B - 1) x D + 1 and B x D cycles later. Each tick is counted
against the value in force, so a limit lowered below a wait's count ends the wait at its
next tick. The timer keeps counting while the job's snoops wait for SNP credit or for the
snoops of other jobs.

The snoops of all jobs leave through one round-robin pick over the 64 tracker jobs and the
8 back-invalidation jobs, one snoop per cycle. Counted from a job start in cycle J, the
first SnpCleanInvalid of the job is on the SNP port as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - First snoop on the SNP port
   * - Earliest
     - Cycle J + 3
   * - SNP counter nonzero from J + 1 on
     - By cycle J + 74. From J + 3 on, the port carries a snoop of another job in every
       cycle before it, and at most 71 such snoops go ahead of it, one for each other job
   * - Waiting for SNP credit
     - At most one cycle later than above for every cycle from J + 1 on in which the
       outbound SNP counter is zero. From J + 3 on, the port is idle in a cycle t only when
       the counter was zero in cycle t - 1 (see `Link layer`_)

For example, when the SNP side has nothing else to send and the counter is zero from J to
J + 9, with a credit returned in cycle J + 9, the first snoop is on the port in cycle
J + 11 and the timer has counted from J + 1. Seen from the ports, a job whose first snoop
is on the port in cycle F started no later than F - 3. It started no earlier than t - 2,
where t is the last cycle before F in which the SNP port was idle although the counter
was nonzero in cycle t - 1. Such a cycle can be J + 1 or J + 2, but none comes later.

With one tick (B of 1) the timeout could come a cycle after the start, before any snoop
had left, and even cores that answer at once would be reinstalled. A write of less than 3
to ``BI_TIMEOUT`` therefore stores 3, so a job lasts at least two full ticks. No
back-invalidation then times out, and no storm starts, as long as every SnpResp of a job
reaches the slice within (B - 1) x D cycles of the job start. That is 2 x D cycles at the
smallest setting and 14,336 cycles with the reset values. The time includes the wait for
the first snoop above and sending the rest, which share the pick with the other jobs (32
snoops for 32 holders). A small ``tick_div`` leaves the cores little time even at the
largest limit (14 x D cycles), and a core that never answers can start a storm at any
setting.

With the reset values (T = 15, D = 1,024, B = 15) and no node owing, S is 144,361 + W
cycles. While a node owes with L = 1,024, S is 668,745 + W. The timeouts and the fence
limit dominate, and with every agent answering promptly a step is far shorter. For
example, the atomic chain step, from one tracker handing the line on to its successor doing the
same with the line in the LLC and no sharers, is 20 cycles, measured as the shortest
spacing of consecutive CompData on the line in ``atomic_contention_1``, ``_2`` and ``_4``
(``make test``).
A chain of 64 atomics then completes within 64 x 20 = 1,280 cycles of the first
hand-over.

The testbench checks every accepted request of every top-level test against this bound,
with the register values the test writes, W as measured, and F only for a request that was
open while its model of the fence clocks shows a node that may owe. The README gives the
longest completion and the least margin. The longest write answer is 3,007 cycles
(``axi_write_limit`` in ``make test``).

The tracker checker holds every tracker to (n + 1) x S cycles from its allocation, with n
counted over the live trackers of its line and without the cycles in which an outbound
credit count is zero. It takes T, D and B from the registers and W as 4,096 cycles, above
the longest write answer of the test memory. It counts F only while the fence's debtor
vectors name a node, with the largest ``FENCE_LIMIT`` value held since they last named
none.

A back-invalidation entry that has nothing left to do after its timeout but put the
unanswered cores back into the SF frees at most 32 cycles after the timeout fires. This
holds when no other op uses its set and no other back-invalidation entry or B-error
restore is waiting for the directory pipeline. When the entry's own reinstall pass can use
no way of the set (every way pinned, for example) and reinstalls nothing, the entry waits
before it asks for the next pass: 16 cycles after the first such pass, 32 after the
second, 64 after the third and 128 after every later one.

A core that answers a back-invalidation after its job has timed out sends a SnpResp with
the htid of that job, and the SnpResp is a stray. The generation has two bits, so a later
job of the same entry can carry the same htid, and such a job must never take the late
SnpResp as an answer about its own line. When the timeout ends a job, each core that was
sent its SnpCleanInvalid and has not answered therefore owes a SnpResp with that htid, and
it owes it until the SnpResp arrives or the core is fenced. A core that owes the entry's
SnpData under `Failed nodes`_ owes the generation in the same way. The slice never sends a
SnpCleanInvalid to a core that owes anything with the same htid, and a job whose cores
include none of the owing cores may use the generation.

A victim goes to a free entry with a generation that no core owes when there is one, so
with every core answering in time a back-invalidation never waits for a generation. Failing
that, the slice offers one free entry and generation at a time, and the SF evicts only a
line that lists none of the cores owing it, choosing among such lines as it always does.
When the set has no such line, the request replays as it does for a full buffer and meets
the next offer. A reinstall that needs a victim stays with its entry until a later op or
pass of its set can carry it, and a lost state word waits for an entry and generation that
no core owes. An entry whose reinstall gives its own slot to the victim follows the same
rule for its own generations.

A core that stays silent owes one generation more after each of its back-invalidations
that times out, and while it owes every generation of every free entry, no line that lists
it can leave the SF. A victim that does not list it is not held up by it, because the rule
only looks at the cores that the victim lists. The fence limit ends this. For example, a
core that is listed on every line of a full set and never answers starts a
back-invalidation storm on that set. With the buffer otherwise idle, after 32 timeouts the
lines of the set stay where they are and the requests that would evict them replay, until
the core is fenced. Its debts are then cancelled and the generations are free again.

Malformed and unexpected input
------------------------------

Every malformed or unexpected input has a defined outcome, is logged with its class, and
leaks no tracker, credit or buffer. A flit without a credit is dropped before anything else
is checked. A REQ, RSP or DAT flit from a node above 39 is dropped next, and then a REQ,
RSP or DAT flit from a fenced node is handled as `Failed nodes`_ says. The remaining
checks of a REQ flit apply in the order of the table, and the first that fails gives the
class. An RSP or DAT flit is checked for its opcode, then for the kind of its source, then
(a SnpResp only) for a defined state in its resp field, and then against the transaction
that its htid names.

.. list-table::
   :header-rows: 1
   :widths: 38 42 20

   * - Input
     - Outcome
     - Class
   * - Unknown REQ opcode
     - Comp with err DERR
     - ``UNKNOWN_OPC``
   * - Bad size or alignment
     - Error completion (below)
     - ``BAD_SIZE``
   * - Address of another slice
     - Error completion
     - ``WRONG_SLICE``
   * - Opcode not allowed for the source kind
     - Error completion
     - ``BAD_SRC_KIND``
   * - REQ, RSP or DAT flit from a node that is not a requester
     - Dropped, no response
     - ``BAD_NODE``
   * - RSP opcode other than SnpResp and CompAck, DAT opcode other than WrData and SnpData
     - Dropped
     - ``UNKNOWN_OPC``
   * - Flit without a credit, any channel
     - Dropped before the buffer
     - ``NO_CREDIT``
   * - Any flit on the inbound SNP channel
     - Dropped, credit returned
     - ``SNP_IN``
   * - SnpResp matching no snoop, from a node not snooped, a duplicate, or a stale
       generation
     - Dropped
     - ``RSP_STRAY``
   * - SnpResp whose resp field holds an undefined state (5 to 7)
     - Dropped
     - ``RSP_STRAY``
   * - CompAck not expected, from a node other than the requester, or from an I/O agent
     - Dropped
     - ``ACK_STRAY``
   * - Data beat not expected, stale, beyond the expected count, or from a node other than
       the expected sender, or SnpData from an I/O agent
     - Dropped
     - ``DAT_STRAY``
   * - Missing data beat, SnpResp, CompAck or memory response
     - Closed by the tracker timeout (see `Tracker timeout`_)
     - ``TRK_TIMEOUT``
   * - Writeback or Evict from a core the SF does not list, no back-invalidation race
     - Completed, data dropped
     - ``WB_UNLISTED``
   * - Credited request without a live grant
     - Handled as a new request
     - ``LATE_GRANT``
   * - RSP or DAT flit from a fenced node
     - Dropped, credit returned
     - ``FENCED``
   * - REQ flit from a fenced node
     - Error completion
     - ``FENCED``

The error completion of a malformed ReadShared, ReadUnique, ReadNoSnp, ExclLoad or
PrefetchRead is CompData (two beats, resp I, err DERR, every poison bit set, data 0) with
no CompAck expected. For an atomic it is one CompData beat of the same form. For every
other request it is Comp with resp I and err DERR. Every error completion carries htid 0
and the request's txnid.

A SnpResp is a stray when its htid names no running snoop job (a tracker or
back-invalidation entry that is free, or a stale generation), when its source is not a
core that the job still waits for, or when that core has already answered. A CompAck is
a stray when its htid names no tracker waiting for one, or when its source is not that
tracker's requester. Only core requests expect a CompAck, so one from an I/O agent is a
stray whatever its htid. A DAT beat is a stray when
it matches no armed buffer, carries a stale generation, exceeds the expected beat count or
comes from a node other than the expected sender in the table below. SnpData from an I/O
agent is a stray as well, because only cores are snooped.

.. list-table:: Expected sender of inbound data
   :header-rows: 1
   :widths: 40 60

   * - Data
     - Expected sender
   * - WrData of a WriteBackDirty, WriteBackClean, WriteNoSnpFull or WriteNoSnpPtl, and
       the operand of an atomic
     - The requester
   * - SnpData for the SnpSharedFwd of a ReadShared, ExclLoad or PrefetchRead
     - The snooped core
   * - SnpData for any other snoop of a request
     - The owner that the SF listed when the request first passed the directory. No core
       when it listed none, or when the owner is itself the requester of a ReadUnique (or
       of an Upgrade or ExclStore that is handled as one because the requester is not
       listed), which is not snooped. An Upgrade or ExclStore handled as ReadUnique on an
       unconfirmed line expects the owner's data also when the owner is the requester
   * - SnpData for a back-invalidation
     - The owner of the line when it left the SF, and no core when it had none. After an
       uncorrectable SF state word, any core, and the second beat must then come from the
       core that sent the first

Only dirty data is sent home, and only the owner can hold the line dirty (see
`Coherence`_), so a clean sharer never sends SnpData. A stray from the wrong node is logged
with its sender as the node. Its data, byte enables, poison, pdirty and inval are ignored,
and it does not count toward the beats that complete the buffer. The expected sender's
beats still complete the buffer when they come, before or after the stray. If they never
come, the tracker or back-invalidation timeout closes the buffer as for any missing data.
For example, when core 5 holds a line in M and an I/O agent writes part of it, SnpData
with the snoop's htid from core 9 is logged ``DAT_STRAY`` with node 9, and the line is
merged from core 5's data only.

A SnpResp with resp 5, 6 or 7 names no state, so the ingress drops it before the snoop
engine sees it, and its snoop job keeps waiting for that core. If no good SnpResp follows,
the tracker or back-invalidation timeout ends the job with the core still listed. That is
the worst case and a safe one, because the SF may list a core that has lost the line but
must never miss one that holds it. The core may have sent SnpData with the dropped
SnpResp, and for a back-invalidation that data can be the only copy of the line. It is
taken home when the timeout ends the job (see ``BI_TIMEOUT`` below).

Errors, ECC and poison
----------------------

Every array is protected by SECDED. A single-bit error is corrected in use and the
corrected value is written back. Poison travels with data through every buffer, the LLC
and the AXI user bits, one bit per 64-bit chunk, and each chunk is coded together with
its poison bit.

.. list-table::
   :header-rows: 1
   :widths: 32 52 16

   * - Event
     - Outcome
     - Class
   * - Correctable error in any array
     - Corrected, written back, counted
     - ``*_CE``
   * - SF state word uncorrectable
     - The line is treated as held by all 32 cores in an unknown state. A
       back-invalidation to every core returns any dirty data to the LLC, then the way
       is freed
     - ``SF_UE_STATE``
   * - One copy of an SF tag word uncorrectable
     - The tag is kept in two copies, and the bad copy is rebuilt from the good one
     - ``SF_CE``
   * - Both copies of an SF tag word uncorrectable
     - The way is invalidated without a snoop, and the error is also logged as
       uncontained (``UNCONTAINED``)
     - ``SF_UE_TAG``
   * - LLC tag uncorrectable
     - The way is invalidated. Uncontained if it may have been dirty
     - ``LLT_UE``
   * - LLC data uncorrectable
     - A clean line is dropped and the request reads memory. In a dirty line the bad
       chunks are poisoned and written back with good check bits, by a demand read as by
       the scrubber, so later readers see the poison and no further error. Every bad beat
       is counted and logged once, even when both the scrubber and a demand read find it
       before it is rewritten or dropped (see the scrubber below). The same holds for a
       correctable beat
     - ``LLD_UE``
   * - AXI SLVERR or DECERR on R
     - Every chunk of the beat is poisoned. A CompData of such a beat carries err OK
       (EXOK for ExclLoad), and its poison bits carry the error
     - ``AXI_RERR``
   * - AXI error on B
     - The line keeps exactly one dirty copy, with every chunk poisoned unless a newer
       write replaced it (see `Memory port`_). A read of that line held behind the write
       gets the written data with every chunk poisoned. Also logged as uncontained
     - ``AXI_BERR``
   * - Back-invalidation not answered within ``BI_TIMEOUT``
     - The snoop job is aborted and ends once its last snoop has been picked for the SNP
       egress register, as a tracker's does. The timer then runs once more (B ticks) when
       data is still owed: by an owner (U or O) that has not answered, which counts as having
       promised its data home, or by a core that answered with dhome set. While it runs, the
       line is not put back into the SF and no request of the line is served. A late
       SnpResp and SnpData of the owing owner with the entry's htid are taken in that run.
       They pay its debt and are not strays. A core that answered, in time or in the run,
       is not put back. The SnpResp of a core other than the owner in the run is still a
       stray (``RSP_STRAY``) that pays its debt, and its core leaves the SF all the same,
       unless the answer has a state other than I or wbpend set, which keeps it listed as
       after any snoop.
       The run ends in one of three ways.
       Data arrives: the line goes into the LLC dirty, any chunk still missing at the end
       of the run poisoned. The owner answers with dhome clear: nothing is filled, because
       it owed no data. Nothing arrives: the line goes into the LLC dirty with every chunk
       poisoned, and ``UNCONTAINED`` is logged.
       Then the cores that did not answer go back into the SF, through a directory pass
       that the entry asks for itself unless an op in its set gets there first. An owner
       that sent nothing goes back as owner in its old state, because its snoop may only
       be late and it may still hold the line unique. Every other core goes back as a
       sharer with no owner (S). For example, a line held SD by core 5 and SC by core 2
       goes back as O with owner 5 when neither answers, beside an LLC copy with every
       chunk poisoned. This is the one case in which the LLC holds a copy while a core is
       owner (see `Coherence`_). A read snoops the owner and gets its data when it still
       has the line, and the poisoned copy otherwise, so no data is lost silently and the
       line keeps one writer.
       When the evicted line named no owner (a way lost to an uncorrectable state word,
       for example), SnpData that the line buffer has taken counts as sent home even when
       the snoopee's SnpResp never counted (one in an undefined state, for example). When
       the timeout ends such a job and no SnpResp promised data, the entry closes its line
       buffer at once. Beats that arrived go into the LLC dirty with any missing chunk
       poisoned and ``UNCONTAINED`` is logged, and a SnpData beat arriving after the close
       is a stray.
       ``BI_TIMEOUT`` is counted once per job and ``UNCONTAINED`` once per entry. A job
       that times out records ``BI_TIMEOUT`` when it ends, and only when a core other than
       a fenced owner is still unanswered then, so an answer taken after the timer ran out
       but before the abort reached the job cancels it. A job that ended in time and whose
       promised data is still missing on the B-th tick records it when the closed buffer
       reports, and data that completes the buffer before the close cancels it.
       For example, core 5 holds a line in UD and answers the back-invalidation with the
       first SnpData beat and a SnpResp in state 6, which the ingress drops. The job ends
       with core 5 silent, and ``BI_TIMEOUT`` is logged. The buffer waits one more run for
       the second beat. When it does not come, the line goes into the LLC dirty with chunks
       4 to 7 poisoned, ``UNCONTAINED`` is logged, and core 5 goes back as S, because its
       data came home.
       The buffer offers its records to the log one per cycle. Entries with records
       pending at once are reported lowest entry first, and each entry gives its
       ``BI_TIMEOUT`` before its ``UNCONTAINED``
     - ``BI_TIMEOUT``
   * - Poisoned chunk under a partial write
     - The poison is cleared only for a chunk that the write covers completely. A WrData
       poison bit poisons its chunk even when the beat enables no byte of it
     - 
   * - Atomic on a poisoned chunk
     - The old value returns poisoned and nothing is written
     - 
   * - Atomic whose operand or compare value is poisoned (a compare-and-swap that does not
       match writes nothing)
     - The result is written with the target chunk poisoned, and the old value returns
       as read
     - 

Memory port
-----------

Every AXI transfer moves one line: AxLEN 1 (two beats), AxSIZE 5, AxBURST INCR, and a
64-byte aligned address built from the line address. WSTRB is all ones. The read ID is
the read slot (0 to 47) and the write ID is the write-queue slot (0 to 31), so at most 48
reads and 32 writes are outstanding. The W beats of a write are sent after its AW
handshake, in AW order and never interleaved. ARUSER is unused. WUSER and RUSER carry the four
poison bits of the beat. A read or a write to a line with an earlier write still waiting
for its B response is held until that response, whatever the response. RREADY and BREADY
are high only while a read or write is outstanding, counted from its ARVALID or AWVALID. A
B whose ID names no outstanding write is dropped. A read whose tracker timed out keeps its
slot until RLAST, and each beat that R gives it from the cycle in which the timeout acts is
dropped and logged once (``AXI_LATE``). A beat taken from R earlier still goes to the
requester when the read is streamed. When the read goes to a line buffer, such a beat that
still waits in the slice for the buffer is dropped and logged the same way. An R beat whose
ID names no outstanding read is dropped and logged the same way. A dropped beat with SLVERR
or DECERR is counted as ``AXI_RERR`` as well, and
its log record is the ``AXI_LATE`` one.

A write whose B carries SLVERR or DECERR keeps its data in the write queue, and the line
then has a single dirty owner, chosen as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Situation
     - Owner of the dirty line
   * - A read held behind the write was granted UC (ReadShared, ExclLoad or PrefetchRead
       with no other sharer, ReadUnique, Upgrade handled as ReadUnique)
     - The requester. Its CompData carries resp UD and every poison bit set, and the line
       is not put back into the LLC. This also holds when the tracker timeout closed the
       read before the B response
   * - Any other held read (a shared grant, ReadNoSnp, or a read for a partial write or an
       atomic), or no read held
     - The LLC. Once no read is held, the line is put back into the LLC dirty with every
       chunk poisoned. The held read gets its granted state with every poison bit set
   * - A newer write of the line is accepted before the line is put back, or a core is
       made the owner of the line
     - The newer write or the owning core, whose copy replaces the failed line. The line
       is not put back into the LLC. An owner that a CleanShared left in U beside its own
       failed write does not count, because the CleanShared takes the line back from it
       first (see below). An owner that never answered the CleanShared's snoop, or whose
       SnpData the timeout closed, stays listed, and the CleanShared puts the failed line
       into the LLC dirty beside it, so the LLC copy counts as the newer write

A held read that its timeout closed before the B response gets no beats made from the
failed write.

For example, a core whose ReadUnique waits behind a failed victim write receives UD
poisoned data and becomes the owner in the SF, and a later ReadShared from another core
snoops it. Only one held read can take the line. When the pass that puts the line back into
the LLC has already been issued, a read that arrives then finds the LLC as the owner and
gets its granted state. That pass can be replayed (every LLC way of the set pinned, for
example). Every request to the line then waits in the directory until the pass has run, so
no read takes the line from memory in that gap.

A newer write can reach memory or the LLC. A full I/O write of the line, or the victim
write of a newer copy, goes into the write queue behind the failed write and takes over
from it. A WriteBackDirty, a back-invalidation that brings dirty data home, or any other
write that leaves the line dirty in the LLC is newer too. A grant that leaves a core as
owner (U or O in the SF) counts in the same way, an Upgrade of a sharer for example. The
pass that would put the line back checks the line when it reaches the directory, and when
the LLC holds it dirty or the SF names an owner, the pass writes nothing and the
write-queue slot is freed.

While the line is in the back-invalidation buffer, the SF cannot show its owner, so the
pass waits until the entry has finished and checks the line then. By that time the entry
has put any dirty data into the LLC and its silent cores back into the SF, a silent owner
that sent nothing as owner beside its poisoned LLC copy. For example, when the SF evicts a
line whose owner got UD by an Upgrade while the victim write was queued, and the owner
never answers the back-invalidation, the pass yields to the reinstalled owner. The pass is
retried when an entry of the buffer frees. No
other restore pass runs while this one waits, because the requests of its line are held
from the moment the entry frees until the pass has run, and the slice holds the requests of
one such line at a time.

A core made the owner of the line while its write is in the write queue must therefore
hold it dirty. From the cycle a write enters the write queue until its slot is freed (by
an OK B response, by the pass that puts the failed line back or yields, or by the held read
that takes it), a grant that the slice sends to make a core the owner is UD, never UC,
unless its data is read from memory. This covers an Upgrade, an ExclStore handled as one,
and a ReadUnique served from the LLC or from data sent home. A read from memory needs no
such rule, because it is held behind the write and a UC grant then becomes UD on a B error.
When the tracker timeout closes a held read before the B response, its data does not come
from memory either, so the zero poisoned CompData carries UD at once.
A CompData forwarded by a snoopee carries the state that the snoopee gives. A core in UD
cannot drop the line silently, so when the restore yields to it the line still leaves the
core through a writeback. After an OK B response the core holds a dirty copy that equals
memory, which costs one writeback.

Take a core that holds the line SC when the LLC evicts it, and the victim write later
fails. The core upgrades before the B response and is granted UD. If it writes the line
and sends WriteBackDirty before the B response, the LLC keeps the writeback without poison.
If it keeps the line instead, written or not, it stays the only dirty copy and the LLC is
not filled. With a UC grant the core would hold the only good copy as a clean line, and a
silent drop would leave the line as whatever the failed write left in memory, without
poison.

A CleanShared makes no grant, but it can leave a clean owner beside a failed write in the
same way. SnpCleanShared turns an owner in M into UC, and the data that the owner sends
home is written to memory. If that write gets SLVERR or DECERR, the owner holds the only
good copy as a clean line. The CleanShared therefore takes the line back before its Comp.
After the B response it checks the line in the directory, and if the SF still names the
owner it left in U, it sends that owner SnpUnique (the recall) and waits for the answer.
The owner goes to I. If it has written the line since the SnpCleanShared, it sends the
newer line home dirty, and the line goes into the LLC dirty without poison. Otherwise
nothing comes home and the owner leaves the SF, unless it answers with wbpend set, in which
case it stays listed as a sharer. The Comp carries DERR in every case.

A CleanShared cannot tell a slow write from a failed one, so it recalls the owner in the
same way when the tracker timeout closes its wait for the B response. The owner then loses
the line even if the write succeeds later. Without the recall, a B error that arrives after
the tracker has freed would find the owner still listed in U, and the restore pass would
yield to a clean copy that the owner is free to drop.

An owner that does not answer the recall before the tracker timeout, or that answers in a
state other than I, may still hold the line. It stays listed, as after any snoop that the
timeout closes or that is answered that way, but as a sharer only, and the line becomes S.
Dirty data that did come home goes into the LLC as above. The restore pass then finds no
owner and puts the failed line back poisoned, so a silent drop by that core cannot lose the
line.

An owner that never answered the SnpCleanShared cannot be recalled, because it still owes
a SnpResp with the tracker's htid (see `Tracker timeout`_). It cannot be listed as a sharer
either, because the late snoop leaves it in UC, or it may not have seen the snoop yet and
still hold the line in UD. The CleanShared has written the line to memory with every chunk
poisoned, and when that write fails, or the timeout closes its wait for the B response, it
puts the same line from its buffer into the LLC dirty, sends no snoop and leaves the SF as
it was. Its Comp carries DERR. The restore pass then finds the LLC holding the line dirty
and writes nothing. This also covers an owner that is fenced, to which no snoop goes at
all.

An owner that answered with its data promised home, but whose SnpData the tracker timeout
closed, cannot be recalled either. It still owes the missing beats with the tracker's htid,
and the recall's SnpData would come with the same htid. The CleanShared has written the line
to memory with the missing chunks poisoned, and when that write fails, or the timeout closes
its wait for the B response, it puts the same line into the LLC dirty beside the owner, sends
no snoop and completes with DERR, as above.

The owner stays listed in U (or O), so a later request of another core snoops it first.
If the owner still holds the line, its answer decides as usual, and dirty data that it sends
home replaces the LLC copy. If it has dropped its clean copy, it answers without data and the
request is served from the LLC with the poison. While the LLC holds the line dirty beside
an owner, a ReadUnique whose data the owner forwards clean (without pdirty) leaves the LLC
copy in place, because the new owner could drop that copy silently. A forward with pdirty
hands the dirty line on, and the LLC copy is dropped as usual. A later CleanShared snoops
the owner as well. Dirty data that the owner sends home is written to memory and the LLC
copy is dropped, and when the owner sends none, the LLC copy is written to memory and
marked clean. When the memory write succeeds after all, the LLC copy is dirty but equal to
memory, which costs one write.

A core that keeps the line through the recall holds it as SC from then on, whatever state
its SnpResp named. It may read its copy and drop it, silently or with Evict, but it must
not write the line until an Upgrade or a ReadUnique has made it the owner again. We list it
as a sharer only, so a read of another core can be served from the LLC without a snoop to
it, and a write that the slice does not know of would be missed. When the memory write
succeeds after all, no restore pass runs and the core is an ordinary sharer. After a B
error the outcomes are these.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - The core that kept the line
     - Outcome
   * - Answered the recall in a state other than I
     - It stays listed as a sharer, the line is S and the Comp carries DERR. The restore
       pass puts the failed line into the LLC dirty with every chunk poisoned, and a
       ReadShared of another core gets it from the LLC with the poison. An Upgrade of the
       core gets Comp UD and drops the LLC copy, so its own copy becomes the line, without
       poison
   * - Writes it back later
     - Evict and WriteBackClean remove the core from the SF, and the line stays poisoned. A
       WriteBackClean that finds the restored line in the LLC leaves it as it is, and one
       that comes before the restore pass allocates the line clean, which the pass then
       overwrites with the poisoned line. A WriteBackDirty, from a core that wrote the line
       before it saw the recall or after an Upgrade, goes into the LLC dirty without poison,
       and a restore pass that comes later yields to it

A core that writes its kept copy without an Upgrade breaks this rule. Reads of other cores
then get the poisoned line from the LLC until its WriteBackDirty arrives, and its data is
lost if another core's Upgrade invalidates it with SnpMakeInvalid.

The pass that puts the failed line back runs only after the tracker that waited for the
write has freed, so it sees the directory as the CleanShared left it. A tracker that is
kept from reuse because a core still owes it a SnpResp (see `Tracker timeout`_) has freed
all the same, so a recalled owner that never answers does not delay the pass. The pass
then finds the LLC holding the newer line dirty, or no owner and puts the failed line back
poisoned. When
the B error comes after the timeout, the tracker has recalled the owner before it freed, and
the pass finds the line in the same way. The
same wait applies to the failed memory write of a WriteNoSnp. A read of the line that
reaches memory before the pass runs is served from the failed data, as for any read held
behind the write.

For example, core 0 holds a line in M and an I/O agent sends CleanShared. Core 0 sends
its data home with pdirty set and keeps the line in UC, and the memory write of the data
gets SLVERR. The slice sends core 0 SnpUnique, core 0 answers I without data, and the
CleanShared completes with DERR. The restore pass then finds no owner and puts the line
into the LLC dirty with every chunk poisoned, so a later ReadShared gets the poison. If
core 0 had dropped its clean copy before the SnpUnique, it answers I all the same.

Had core 0 never answered the SnpCleanShared, the CleanShared writes the line to memory
with every chunk poisoned. After the SLVERR it puts that line into the LLC dirty, sends no
snoop, and completes with DERR, and the restore pass writes nothing. A ReadShared of core 5
then snoops core 0. If core 0 has cleaned and dropped its copy meanwhile, it answers I
without data and core 5 gets the poisoned line from the LLC.

Line buffer writes
------------------

Each tracker and back-invalidation entry has a line buffer with two write ports, one per
half. LLC data returns and inbound DAT beats are never refused, and a memory return for a
buffer (held at R through RREADY) and an ALU result share a third write slot, which waits
while the first two take both halves. The shared slot goes ahead of the inbound beats once
it has been refused in 4 cycles in a row, and the inbound beat then waits in the buffers'
inbound queue. If an LLC return still takes the half that the shared slot needs in that
fifth cycle, no read of the LLC data array into a line buffer starts from the next cycle
until the shared slot has been written. A read that started before the hold still returns
its last beat to the line buffers, at most 6 cycles after the hold began. The shared slot
is therefore refused in at most 11 cycles in a row. A memory return and an ALU result that
wait together take the slot in turn, so each is written within 24 cycles of reaching the
head of its queue or the last ALU stage. Reads of the LLC into the data egress or the
write queue are not held, but one queued behind a held read in its bank waits with it.
For example, with an LLC return and an inbound beat for a line buffer in every cycle, none
of them bound to a half by data already in the buffer, a waiting memory beat is written in
its fifth cycle at the head of the queue, ahead of that cycle's inbound beat.

Reset and initialization
------------------------

``rst_n`` resets the whole slice. It is asserted inside the slice at once and released
two clock edges after it rises. While it is low, and until array initialization has
finished, no port accepts a transfer: no link credit is given, AXI valids and readies are
low, and ``apb_pready`` is low from the cycle in which ``rst_n`` falls. The outbound credit
inputs are the exception, because the logic behind them is only the egress credit
counters, which leave reset with ``rst_n`` and count credits from the first clock edge at
which it is high (see `Link layer`_). For this reason ``rst_n`` must rise synchronously to
``clk``, with the setup and hold time of any other input. An inbound flit sent in the first
two cycles after ``rst_n`` rises, while the internal reset is still asserted, is ignored
without a log record. From the third cycle on, a flit sent before the slice has given a
credit is dropped and logged (``NO_CREDIT``) as described in `Link layer`_. Initialization
writes every set of the SF and LLC tag arrays invalid, one set per cycle (1,024 cycles),
and then the inbound link credits are advertised. An APB access may start in the first
cycle after ``rst_n`` rises, and it completes once the internal reset has been released,
with extra wait states. ``STATUS.init_done`` tells when requests can be sent. A reset loses all coherence state,
so the private caches and the memory path must be reset together with the slice.

Registers
---------

Registers are 32 bits wide at 4-byte aligned offsets. Every APB transfer takes one wait
state: PREADY rises in the second cycle of the access phase. A write takes effect at the
end of the first access cycle, so a configuration change applies from the cycle in which
PREADY is high. Reserved bits read 0 and ignore writes. PPROT is ignored.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Access
     - Meaning
   * - RO
     - Read only. A write is ignored, without PSLVERR
   * - RW
     - Read and write. Each byte is written only when its PSTRB bit is set
   * - W1C
     - A 1 written in a byte enabled by PSTRB clears that bit. A bit set by an event in the
       same cycle stays set
   * - WC
     - Any write, whatever its data and PSTRB, clears the whole register. An event in the
       same cycle is counted after the clear

A floor (``GRANT_RECLAIM``, ``QOS_AGING``, ``BI_TIMEOUT``, ``FENCE_LIMIT``) applies to the
value after the PSTRB byte merge.

A read or write of an offset that is not in the table, or that is not 4-byte aligned,
completes with PSLVERR, and a read returns 0. PRDATA is 0 for every write.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - Offset
     - Name
     - Access
     - Fields and reset value
   * - 0x000
     - ID
     - RO
     - 0x56480001
   * - 0x004
     - STRAP
     - RO
     - node_id [6:0], slice_idx [12:8]
   * - 0x008
     - STATUS
     - RO
     - init_done [0]
   * - 0x010
     - TRK_TIMEOUT
     - RW
     - tick_div [15:0] = 0x0400, limit [19:16] = 0xF (see `Tracker timeout`_)
   * - 0x014
     - PF_THRESH
     - RW
     - threshold [6:0] = 8
   * - 0x018
     - QOS_SHARE
     - RW
     - guaranteed trackers of class 0 [6:0], 1 [14:8], 2 [22:16], 3 [30:24], each 8. The
       shares may add up to more than 64, and the shared pool then keeps one tracker. A
       changed value is used from the next cycle and restarts the aging counts and the
       grant-order bound (see `Retry and credit grants`_)
   * - 0x01C
     - GRANT_RECLAIM
     - RW
     - cycles [15:0] = 0x1000. A write of less than 0x100 stores 0x100, without PSLVERR
   * - 0x020
     - QOS_AGING
     - RW
     - grants [7:0] = 1. A write of 0 stores 1, without PSLVERR. A changed value is used
       from the next cycle and restarts the aging counts and the grant-order bound (see
       `Retry and credit grants`_)
   * - 0x024
     - SCRUB_CTRL
     - RW
     - enable [0] = 0, interval [31:16] = 0x0100
   * - 0x028
     - BI_TIMEOUT
     - RW
     - limit [3:0] = 0xF, in ticks of the ``TRK_TIMEOUT`` prescaler. A write of less than
       3 stores 3, without PSLVERR (see `Completion bound`_)
   * - 0x02C
     - FENCE_LIMIT
     - RW
     - limit [11:0] = 0x400, in ticks of 256 cycles. A write of less than 0x40 stores
       0x40, without PSLVERR. A fence clock takes the value when it starts (see `Failed
       nodes`_)
   * - 0x030
     - FENCE_CORES
     - RO
     - One bit per core, bit i for node i, set when the node is fenced, reset 0
   * - 0x034
     - FENCE_IO
     - RO
     - One bit per I/O agent in [7:0], bit i for node 32 + i, reset 0
   * - 0x100
     - RAS_STATUS
     - W1C
     - One sticky bit per event class (bit = class number), reset 0
   * - 0x104
     - RAS_IRQ_EN
     - RW
     - One enable per class, reset 0
   * - 0x108
     - RAS_FIRST_INFO
     - RO
     - class [4:0], node [14:8], valid [31] of the first logged event since the last clear
   * - 0x10C, 0x110
     - RAS_FIRST_ADDR_LO, _HI
     - RO
     - PA[31:0], and PA[47:32] in [15:0]
   * - 0x114
     - RAS_FIRST_SYN
     - RO
     - info [15:0] of the event
   * - 0x118
     - RAS_LOG_CTRL
     - RO, W1C
     - count [3:0] and overflow [8] read only. Writing 1 to [31] empties the log, the
       first event and overflow
   * - 0x120 + 16 x i
     - RAS_LOG[i], i = 0 to 7
     - RO
     - Four words as RAS_FIRST_INFO, _ADDR_LO, _ADDR_HI, _SYN. An entry at or past the
       count reads 0
   * - 0x200 + 4 x c
     - ERR_CNT[c], c = 0 to 31
     - WC
     - Count of class c, saturating at 0xFFFFFFFF
   * - 0x300 + 4 x k
     - PERF[k], k = 0 to 11
     - WC
     - 0 requests accepted (credited resends included), 1 RetryAck, 2 Declined, 3 LLC
       hits, 4 LLC misses, 5 snoops sent, 6 DAT flits sent, 7 AXI reads, 8 AXI writes,
       9 SF evictions, 10 tracker busy cycles (sum of busy trackers), 11 cycles. Wrapping

LLC hits and misses are counted once per ReadShared, ExclLoad, PrefetchRead, ReadUnique,
Upgrade handled as ReadUnique, ExclStore handled as ReadUnique, ReadNoSnp and atomic, when
it first passes the directory.

Every event of a class adds one to ERR_CNT of that class and sets its RAS_STATUS bit a few
cycles after the event, and events of one class from several units in one cycle are all
counted. ``irq`` is high one cycle after any bit of RAS_STATUS AND RAS_IRQ_EN is set. Each source unit offers
at most one event per cycle to the log, and the log takes one per cycle, in the order snoop
filter, LLC tags, LLC data, memory interface, line buffers, tracker, snoop engine,
arbiter, ingress, fence. Events not taken are only counted. The line buffers can raise up to five
events in one cycle, so they queue their events and offer one per cycle, oldest first and
within a cycle in the order ``BUF_UE``, inbound ``DAT_STRAY``, ``DAT_STRAY`` of a queued
beat dropped at its write, ``AXI_LATE``, ``BUF_CE``. Up to eight events wait behind the one
on offer, and an event that finds eight waiting is only counted. The log keeps the first eight taken
events after a clear, and a taken event that finds it full sets overflow. RAS_FIRST
holds the first taken event after a clear. An event taken in the cycle of a clear is kept
as the first entry. The ``UNCONTAINED`` event that comes with an ``SF_UE_TAG`` or an
``LLT_UE`` is counted and sets its RAS_STATUS bit, but it is never offered to the log, so
the array error's own record stands for both.

.. list-table:: Log record contents
   :header-rows: 1
   :widths: 34 16 14 36

   * - Class
     - Address
     - Node
     - Info [15:0]
   * - ``UNKNOWN_OPC``, ``BAD_SIZE``, ``WRONG_SLICE``, ``BAD_SRC_KIND``, ``BAD_NODE``,
       ``NO_CREDIT``, ``SNP_IN``, ``FENCED``
     - request or snoop address, else 0
     - source
     - channel [15:14] (0 REQ, 1 SNP, 2 RSP, 3 DAT), opcode [12:8], and txnid [7:0] for
       REQ or htid [7:0] for the other channels
   * - ``RSP_STRAY``
     - 0
     - source
     - resp [12:10] for an undefined state (else 0), job found [9], htid [8:0]
   * - ``ACK_STRAY``
     - 0
     - source
     - htid [8:0]
   * - ``DAT_STRAY``
     - 0
     - source
     - opcode [15:13], beat [12], htid [8:0]
   * - ``TRK_TIMEOUT``
     - request address
     - requester
     - tracker [5:0]
   * - ``WB_UNLISTED``
     - request address
     - requester
     - opcode [10:6], tracker [5:0]
   * - ``LATE_GRANT``
     - request address
     - requester
     - qos [15:14], opcode [12:8], txnid [7:0]
   * - ``GRANT_RECLAIM``
     - 0
     - requester
     - qos [15:14], tracker [5:0]
   * - ``SF_CE``, ``SF_UE_STATE``, ``SF_UE_TAG``, ``LLT_CE``, ``LLT_UE``, ``REPL_ECC``
     - set only (PA[20:11])
     - 0
     - syndrome [15:8], word [6:4], way [3:0]
   * - ``LLD_CE``, ``LLD_UE``
     - set only
     - 0
     - way [15:12], beat [10], chunk [9:8], syndrome [7:0]
   * - ``AXI_RERR``, ``AXI_LATE``
     - line address, or 0 for an ID that names no outstanding read
     - 0
     - tracker [15:10], RID [9:4], RRESP [3:2], RLAST [1], served [0]. The fields are the
       beat's own, also for a beat dropped by the line buffers. Served is 1 for a beat that
       the slice made from a failed write's data (see `Memory port`_), which has RID and
       RRESP 0. The tracker is 0 for an ID that names no outstanding read
   * - ``AXI_BERR``, and the ``UNCONTAINED`` entry that follows it
     - line address
     - 0
     - BRESP [6:5], write slot [4:0]
   * - ``WQ_ECC``
     - line address
     - 0
     - write slot [15:11], uncorrectable [10], chunk [9:8], syndrome [7:0]
   * - ``BUF_CE``, ``BUF_UE``
     - 0
     - 0
     - ALU read [12], buffer [11:5], beat [4], one bit per chunk in error [3:0]. The
       buffer is the tracker number, or 64 + n for back-invalidation entry n. Each read
       that finds an error raises its own event, so a beat read twice is counted twice.
       A read by the ALU also checks the operand store, and an error in operand word 0
       or 1 sets chunk bit 0 or 1
   * - ``BI_TIMEOUT``, and the ``UNCONTAINED`` entry of a back-invalidation
     - line address
     - 0
     - entry [2:0]
   * - ``FENCED_OWNER``
     - line address
     - fenced core
     - back-invalidation [8], tracker [5:0] or entry [2:0]
   * - ``UNCONTAINED`` entry of a fence
     - 0
     - fenced node
     - 0x8000

The scrubber runs while ``SCRUB_CTRL.enable`` is set and initialization has finished. It
waits ``interval`` cycles, asks for one scrub pass of the next set, and starts waiting
again once the pass is issued. A pass corrects the SF and LLC tag words of the set and
then reads both beats of every valid LLC way of the set that no tracker holds. These data
reads, and the write-backs they cause, use bank cycles that no demand read or write wants
while they can. A scrub read or write-back that has waited 8 cycles takes the next cycle in
which neither the second beat of a demand read nor a fill uses its bank, and no demand read
starts in that cycle, so it waits at most 16 cycles. The next pass is not issued before the
data reads of the previous one have finished, also at interval 0. The data reads of a pass
end at most 8 x w + 16 cycles after the pass is issued on an idle slice, and at most
74 x w + 16 cycles under any load, for w ways to read. Sets are scrubbed in order and the
walk wraps. Clearing enable restarts the wait.

The scrubber asks for the next pass 2 cycles after the data reads end, or ``interval`` cycles
after the previous pass was issued if that is later. With no back-invalidation or B-error restore pass waiting for the
directory pipeline, a scrub pass is issued at most 72 cycles after it is asked for. At
interval 0 a walk therefore takes at most 74 x w + 96 cycles per set, where w is the largest
number of ways read in a set, plus one more pass for each set with a clean line to drop.
For example, with two valid ways in each of the 1,024 sets, a full walk ends within
249,856 cycles, also while LLC-hit reads keep DAT egress busy.

A correctable chunk found by these reads is written back corrected (``LLD_CE``). An
uncorrectable chunk (``LLD_UE``) in a dirty line is rewritten with its poison bit set and
its data bits as read, so the line stays dirty and the poison reaches the next reader and
memory. A demand read does the same. A clean line with an uncorrectable chunk is dropped by
a second pass of the same set, so the next access reads memory. That pass drops the way
only if it still holds the same line, clean and not held by a tracker. A way that a request
writes after the first pass is left to that write. A second pass not yet issued when enable
is cleared is given up.

A demand read can reach such a clean line before the second pass (or the scrubber can read
a line whose demand refetch has not yet dropped it). The data array keeps the last four
beats of clean lines that it has reported uncorrectable, by bank, row and beat, until a fill
writes that row. A later read of one of them reports nothing, so the error is counted and
logged once.

The event classes, in RAS_STATUS bit order, are: 0 ``UNKNOWN_OPC``, 1 ``BAD_SIZE``,
2 ``WRONG_SLICE``, 3 ``BAD_SRC_KIND``, 4 ``BAD_NODE``, 5 ``NO_CREDIT``, 6 ``SNP_IN``,
7 ``RSP_STRAY``, 8 ``ACK_STRAY``, 9 ``DAT_STRAY``, 10 ``TRK_TIMEOUT``, 11 ``WB_UNLISTED``,
12 ``LATE_GRANT``, 13 ``GRANT_RECLAIM``, 14 ``SF_CE``, 15 ``SF_UE_STATE``, 16 ``SF_UE_TAG``,
17 ``LLT_CE``, 18 ``LLT_UE``, 19 ``LLD_CE``, 20 ``LLD_UE``, 21 ``AXI_RERR``, 22 ``AXI_BERR``,
23 ``AXI_LATE``, 24 ``BUF_CE``, 25 ``BUF_UE``, 26 ``BI_TIMEOUT``, 27 ``WQ_ECC``,
28 ``REPL_ECC``, 29 ``UNCONTAINED``, 30 ``FENCED``, 31 ``FENCED_OWNER``.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Value
   * - Unloaded LLC-hit read with no sharers, REQ flit in to first DAT flit out
     - at most 14 cycles with no other op in the slice (a scrub pass counts as one); a read
       that meets a scrub pass of its own set waits up to 4 cycles more for the set interlock
   * - 32 cores issuing LLC-hit reads at uniform random addresses, over 20,000 cycles
     - at least 0.45 lines per cycle
   * - All 32 cores doing atomics on one line
     - each request within 3,000 cycles, from its first REQ flit (retries included) to its
       CompData, with up to four atomics outstanding per core in any QoS classes, with
       ``QOS_SHARE`` and ``QOS_AGING`` at their reset values
   * - Two agents injecting one malformed message per 100
     - every well-formed transaction completes with correct data, every injection is
       logged in its class, and all 64 trackers are free at drain
