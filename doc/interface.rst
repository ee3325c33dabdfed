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
     - Asynchronous reset, active low, released synchronously inside the slice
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

Inbound, the slice holds an 8-flit buffer per channel. After reset and array
initialization it pulses ``*_in_crd`` once per cycle until it has given 8 credits on each
channel, and afterwards it returns one credit for each flit that leaves its buffer. A
flit that arrives while the sender holds no credit from the slice is dropped before the
buffer and logged (class ``NO_CREDIT``). The sender's credit count is unchanged by it.

Outbound, the slice keeps a counter per channel of the credits the mesh has returned
(saturating at 15, zero after reset) and sends a flit only when the counter is nonzero.

Flit formats
------------

Fields are listed from bit 0 upward. Node IDs are 7 bits. Cores are nodes 0 to 31 and
I/O agents are nodes 32 to 39.

The home transaction ID (HTID, 9 bits) names the slice's side of a transaction. Bit 8 is
0 for a tracker, and then bits 7:6 hold the tracker's 2-bit generation and bits 5:0 the
tracker number. The generation advances each time the tracker frees, so a late response
to an earlier transaction is recognized as stale. Bit 8 is 1 for a back-invalidation
entry, with its generation in bits 7:6 and its number in bits 2:0.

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
       the CompAck must carry; inbound, the HTID being answered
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
     - HTID (CompData: the ID for the CompAck; WrData and SnpData: the home ID addressed)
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
indexed by PA[20:11]. A request whose address belongs to another slice is malformed.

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
compare value in bytes 15:8 (or 11:8 for 32 bits). The CompData beat of an atomic carries
the old value in its low bytes, zero elsewhere, and poison bit 0 set when the target
chunk was poisoned. Data of a ReadNoSnp and of a ReadShared always cover the whole line.

CompAck follows every CompData or Comp for ReadShared, ReadUnique, Upgrade, ExclLoad,
ExclStore and PrefetchRead, and it carries the htid of that completion. The slice keeps
the line's tracker until the CompAck arrives, so a later snoop for the line cannot reach
the requester ahead of its data.

Coherence
---------

Cores run MOESI. The resp field names the states SC (S), UC (E), UD (M) and SD (O). The
SF keeps, per line, a state (I, S, U or O), an owner and a 32-bit sharer vector. U means
one core holds the line in E or M and is the owner. O means the owner holds dirty data
and others may share it. The vector may list cores that no longer hold the line, because
silent loss is allowed on the home's side only in that direction: the SF is a superset of
the caches and never a subset.

The LLC is non-inclusive. A valid LLC copy means that no core holds the line in E or M,
and at most one of a dirty LLC copy and a core in M or O holds the line dirty.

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
     - Owner in U or O: SnpSharedFwd to the owner, which forwards CompData SC to the
       requester and keeps SD or SC. Sharers only, LLC hit, or nothing listed and LLC
       hit: CompData SC from the LLC, and the LLC keeps the line. Sharers only and LLC
       miss: SnpSharedFwd to the lowest-numbered sharer. Nothing listed and LLC miss:
       CompData UC streamed from memory, and the requester becomes the owner.
   * - ReadUnique
     - The owner is the one other holder: SnpUniqueFwd to it, and it forwards CompData UC
       (UD if it held dirty data). Otherwise every other holder gets SnpUnique, dirty data
       comes home, and the CompData (UD if any copy was dirty, else UC) is sent by the
       home from the returned data, the LLC or memory, after every SnpResp is in. The LLC
       copy is dropped. The requester becomes the owner.
   * - Upgrade
     - Requester listed: every other holder gets SnpMakeInvalid, the LLC copy is dropped,
       and Comp grants UD if the line was O or the LLC copy was dirty, else UC. Requester
       not listed (its copy was invalidated meanwhile): handled as ReadUnique.
   * - ExclStore
     - The requester's exclusive monitor is set and holds the line: as Upgrade, with err
       EXOK. Otherwise Comp with err EXFAIL and no change of state.
   * - WriteBackDirty
     - CompDBIDResp, then WrData. The writer is removed from the SF. The data is written
       into the LLC dirty (allocated on a miss). Data marked inval is dropped.
   * - WriteBackClean
     - CompDBIDResp, then WrData. The writer is removed from the SF. On an LLC hit nothing
       is written and the dirty bit is kept. On a miss the line is allocated clean only
       when no owner remains.
   * - Evict
     - Comp. The writer is removed from the SF.
   * - CleanShared
     - A listed owner gets SnpCleanShared, and its dirty data is written to memory. A dirty
       LLC copy is written to memory and becomes clean. Comp follows the AXI write
       response.
   * - MakeInvalid
     - Every listed core gets SnpMakeInvalid, the LLC copy is dropped, the SF entry ends I,
       then Comp.
   * - ReadNoSnp
     - A listed owner gets SnpOnce. Dirty data returned by it is sent. Otherwise the LLC
       copy, or memory. No state changes. CompData resp I.
   * - WriteNoSnpFull, WriteNoSnpPtl
     - Every listed core gets SnpUnique and the SF entry ends I. A partial write is merged
       in the tracker's buffer over the line from a dirty snoopee, the LLC or memory (a
       line found nowhere else is read from memory). The full line is written to the LLC
       on a hit (dirty) and to memory on a miss.
   * - Atomics
     - Every listed core gets SnpUnique with dirty data home, and the SF entry ends I. The
       operation runs on the line, which is then allocated dirty in the LLC. The old value
       returns in CompData.

When a writeback, clean writeback or Evict comes from a core the SF does not list, it is
a legal race only if a back-invalidation of that line was answered by that core with
wbpend set. The slice counts such answers per core. The request completes as usual, its
data is dropped and the count is decreased. Without such a count the request is a
violation: it completes, its data is dropped, and it is logged (class ``WB_UNLISTED``).

Snoops and snoop responses
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every snoop gets exactly one SnpResp from its target. Data sent to the home is two
SnpData beats with the snoop's htid. Data forwarded to a requester is two CompData beats
from the snoopee, with tgt = fwd_node, txnid = fwd_txnid, htid = the snoop's htid and
resp = the granted state. The requester then sends CompAck to the home with that htid.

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
the data, it serves the snoop from its writeback buffer, and when the snoop takes the data
(forwarded or sent home) it later sends that writeback's data with inval set. Because a
dirty snoopee with a pending writeback will not keep the line in O, it also sends the
data home with pdirty set when it forwards, and the slice allocates that data dirty in
the LLC. A core whose Evict is pending answers I with wbpend set and no data. When a
forwarding snoop is answered without forwarding, the slice sends the data itself, from
data returned by a snoopee, from the LLC or from memory. When wbpend is set, the slice
keeps the core listed so that its crossing writeback finds itself listed.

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
       completes with its data marked inval and dropped. An Evict that crosses a
       forwarding snoop gets no forwarding, so the slice supplies the data.
   * - Upgrade against Upgrade
     - The first accepted wins and gets Comp. Its SnpMakeInvalid removes the other copy,
       so the second is no longer listed and receives CompData as for ReadUnique.
   * - Exclusive pair against a write
     - ExclLoad sets the requester's monitor. ReadUnique, Upgrade, a successful
       ExclStore, WriteNoSnp, MakeInvalid and atomics to the line clear every monitor on
       it when they pass the directory. ExclStore succeeds only if its monitor is still
       set when it passes the directory.
   * - Back-invalidation against a request from the victim core
     - A request for a line that is being back-invalidated waits until the
       back-invalidation has finished, and then sees the line as absent from the SF
       (and usually present in the LLC with the returned dirty data).
   * - I/O write against cached copies
     - Every copy is invalidated before the write completes.
   * - Victim write against a later read or write
     - A memory read or write of a line with an earlier write to memory still waiting for
       its response waits for that response.
   * - Atomic to a line Modified in a core
     - The core is snooped with SnpUnique, its data comes home, and the atomic runs on it.

Retry and credit grants
-----------------------

The arbiter accepts a request when its QoS class may take a free tracker. Each class has
a guaranteed share of the 64 trackers (``QOS_SHARE``) and the trackers outside the
guaranteed shares are used by any class. A request that cannot be accepted gets
RetryAck with its qos, and the slice records one pending grant for that requester and
class. When a tracker frees and grants are pending, the slice chooses the class (highest
first, but a lower class with pending grants is served after ``QOS_AGING`` grants to
higher classes), and within the class the earliest declined request. It holds the tracker
and sends PCrdGrant with that class to the requester. The requester resends one of its
retried requests of that class with the credited bit set, and that request is accepted
into the held tracker.

A grant that is not used within ``GRANT_RECLAIM`` cycles after its PCrdGrant left the
slice is reclaimed and logged (``GRANT_RECLAIM``). A credited request that finds no live
grant is handled as a new request and logged (``LATE_GRANT``).

A PrefetchRead is answered Declined, which is final, when fewer free trackers remain than
``PF_THRESH``.

Completion bound
----------------

The slice serializes requests to one line, so a request's completion time depends on its
place in the line's chain. Every accepted request completes within
(n + 1) x (3 x (T + 1) x D + 512) cycles of its acceptance, where n is the number of
earlier accepted requests to the same line still in the slice, T is the ``TRK_TIMEOUT``
limit and D its tick divider. The term 3 x (T + 1) x D covers the three phases in which a
tracker can wait on an outside agent (snoop responses, data, CompAck), each of which is
closed by the tracker timeout. With the reset values and all agents answering promptly
the step is far shorter: with all 32 cores doing atomics on one line each request
completes within 3,000 cycles.

Malformed and unexpected input
------------------------------

Every malformed or unexpected input has a defined outcome, is logged with its class, and
leaks no tracker, credit or buffer.

.. list-table::
   :header-rows: 1
   :widths: 38 42 20

   * - Input
     - Outcome
     - Class
   * - Unknown opcode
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
   * - REQ from a node that is not a requester
     - Dropped, no response
     - ``BAD_NODE``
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
   * - CompAck not expected
     - Dropped
     - ``ACK_STRAY``
   * - Data beat not expected, stale, or beyond the expected count
     - Dropped
     - ``DAT_STRAY``
   * - Missing data beat, SnpResp, CompAck or memory response
     - Closed by the tracker timeout: missing data is sent poisoned, an unanswered
       snoopee stays listed
     - ``TRK_TIMEOUT``
   * - Writeback or Evict from a core the SF does not list, no back-invalidation race
     - Completed, data dropped
     - ``WB_UNLISTED``
   * - Credited request without a live grant
     - Handled as a new request
     - ``LATE_GRANT``

The error completion of a malformed ReadShared, ReadUnique, ReadNoSnp, ExclLoad or
PrefetchRead is CompData (two beats, resp I, err DERR, every poison bit set, data 0) with
no CompAck expected. For an atomic it is one CompData beat of the same form. For every
other request it is Comp with err DERR.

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
   * - SF tag word uncorrectable
     - The tag is kept in two copies. The good copy is used and the line is recovered as
       above. If both copies are bad the way is invalidated and the error is uncontained
     - ``SF_UE_TAG``
   * - LLC tag uncorrectable
     - The way is invalidated. Uncontained if it may have been dirty
     - ``LLT_UE``
   * - LLC data uncorrectable
     - A clean line is dropped and the request reads memory. In a dirty line the bad
       chunks are poisoned
     - ``LLD_UE``
   * - AXI SLVERR or DECERR on R
     - Every chunk of the beat is poisoned
     - ``AXI_RERR``
   * - AXI error on B
     - A read of that line held behind the write gets the written data with every chunk
       poisoned and dirtiness passed (UD). If no read or write of the line is held, the
       line is put back into the LLC dirty with every chunk poisoned. Uncontained
     - ``AXI_BERR``
   * - Poisoned chunk under a partial write
     - The poison is cleared only for a chunk that the write covers completely
     - 
   * - Atomic on a poisoned chunk
     - The old value returns poisoned and nothing is written
     - 

Memory port
-----------

Every AXI transfer moves one line: AxLEN 1 (two beats), AxSIZE 5, AxBURST INCR, and a
64-byte aligned address built from the line address. WSTRB is all ones. The read ID is
the read slot (0 to 47) and the write ID is the write-queue slot (0 to 31), so at most 48
reads and 32 writes are outstanding. ARUSER is unused. WUSER and RUSER carry the four
poison bits of the beat. A read or a write to a line with an earlier write still waiting
for its B response is held until that response. A read whose tracker timed out keeps its
slot until RLAST, and its beats are dropped and logged (``AXI_LATE``).

Reset and initialization
------------------------

``rst_n`` resets the whole slice. While it is low, and until array initialization has
finished, no port accepts a transfer: no link credit is given, AXI valids and readies are
low, and ``apb_pready`` is low while ``rst_n`` is low. Initialization writes every set of
the SF and LLC tag arrays invalid, one set per cycle (1,024 cycles), and then the inbound
link credits are advertised. The APB port is usable from the first cycle after reset and
``STATUS.init_done`` tells when requests can be sent. A reset loses all coherence state,
so the private caches and the memory path must be reset together with the slice.

Registers
---------

Registers are 32 bits wide at 4-byte aligned offsets. RW registers honor PSTRB. A read of
an unmapped offset returns 0 with PSLVERR, and a write to it or to a read-only register
is ignored with PSLVERR. Every configuration register takes effect in the cycle after
the write.

.. list-table::
   :header-rows: 1
   :widths: 10 20 12 58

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
     - tick_div [15:0] = 0x0400, limit [19:16] = 0xF. A tracker waiting on an outside
       agent times out after limit ticks of tick_div cycles
   * - 0x014
     - PF_THRESH
     - RW
     - threshold [6:0] = 8
   * - 0x018
     - QOS_SHARE
     - RW
     - guaranteed trackers of class 0 [6:0], 1 [14:8], 2 [22:16], 3 [30:24], each 8
   * - 0x01C
     - GRANT_RECLAIM
     - RW
     - cycles [15:0] = 0x1000
   * - 0x020
     - QOS_AGING
     - RW
     - grants [7:0] = 16
   * - 0x024
     - SCRUB_CTRL
     - RW
     - enable [0] = 0, interval [31:16] = 0x0100 cycles between scrub passes
   * - 0x028
     - BI_TIMEOUT
     - RW
     - limit [3:0] = 0xF ticks of TRK_TIMEOUT.tick_div for a back-invalidation
   * - 0x100
     - RAS_STATUS
     - W1C
     - One sticky bit per event class (bit = class number)
   * - 0x104
     - RAS_IRQ_EN
     - RW
     - One enable per class, reset 0
   * - 0x108
     - RAS_FIRST_INFO
     - RO
     - class [4:0], node [14:8], valid [31] of the first error since the last clear
   * - 0x10C, 0x110
     - RAS_FIRST_ADDR_LO, _HI
     - RO
     - PA[31:0], PA[47:32]
   * - 0x114
     - RAS_FIRST_SYN
     - RO
     - info [15:0] (syndrome, way or beat)
   * - 0x118
     - RAS_LOG_CTRL
     - RW
     - count [3:0] RO, overflow [8] RO; writing 1 to [31] clears the log and the first
       error
   * - 0x120 + 16 x i
     - RAS_LOG[i], i = 0 to 7
     - RO
     - Four words as RAS_FIRST_INFO, _ADDR_LO, _ADDR_HI, _SYN
   * - 0x200 + 4 x c
     - ERR_CNT[c], c = 0 to 31
     - RW
     - Saturating count of class c; a write clears it
   * - 0x300 + 4 x k
     - PERF[k], k = 0 to 11
     - RW
     - 0 requests accepted, 1 RetryAck, 2 Declined, 3 LLC hits, 4 LLC misses, 5 snoops
       sent, 6 DAT flits sent, 7 AXI reads, 8 AXI writes, 9 SF evictions, 10 tracker busy
       cycles (sum of busy trackers), 11 cycles. Wrapping; a write clears it

The event classes, in RAS_STATUS bit order, are: 0 ``UNKNOWN_OPC``, 1 ``BAD_SIZE``,
2 ``WRONG_SLICE``, 3 ``BAD_SRC_KIND``, 4 ``BAD_NODE``, 5 ``NO_CREDIT``, 6 ``SNP_IN``,
7 ``RSP_STRAY``, 8 ``ACK_STRAY``, 9 ``DAT_STRAY``, 10 ``TRK_TIMEOUT``, 11 ``WB_UNLISTED``,
12 ``LATE_GRANT``, 13 ``GRANT_RECLAIM``, 14 ``SF_CE``, 15 ``SF_UE_STATE``, 16 ``SF_UE_TAG``,
17 ``LLT_CE``, 18 ``LLT_UE``, 19 ``LLD_CE``, 20 ``LLD_UE``, 21 ``AXI_RERR``, 22 ``AXI_BERR``,
23 ``AXI_LATE``, 24 ``BUF_CE``, 25 ``BUF_UE``, 26 ``BI_TIMEOUT``, 27 ``WQ_ECC``,
28 ``REPL_ECC``, 29 ``UNCONTAINED``.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Value
   * - Unloaded LLC-hit read with no sharers, REQ flit in to first DAT flit out
     - at most 14 cycles
   * - 32 cores issuing LLC-hit reads at uniform random addresses, over 20,000 cycles
     - at least 0.45 lines per cycle
   * - All 32 cores doing atomics on one line
     - each request within 3,000 cycles
   * - Two agents injecting one malformed message per 100
     - every well-formed transaction completes with correct data, every injection is
       logged in its class, and all 64 trackers are free at drain
