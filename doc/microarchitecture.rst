=====================================
Tenorite-HN Slice Microarchitecture
=====================================

The slice runs on one clock with one synchronous reset. Every request makes
one pass through a four-stage main pipeline, which reads the snoop filter
(SF) and SLC tags, checks the line against the transactions in flight,
decides the whole flow and commits the final tag state. The flow then runs
as a plan in a tracker entry, with no further tag access. The behaviour at
the ports is specified in the interface specification (``doc/interface.rst``).

1. Units
========

The units and their jobs are given in the following table. Shared modules
(SECDED codec, FIFOs, arbiters, link endpoints and the single-port RAM
wrapper) sit beside them with the ``th_`` prefix.

==============  ==============================================================
Unit            Job
==============  ==============================================================
th_ingress      Request receive buffer, source and form checks, error
                responder, tracker pool, QoS reservations, RetryAck and
                oldest-first PCrdGrant
th_hazard       Address CAM over trackers and write-back entries, owner and
                waiter chains with way records, locked-way masks, wake-up
th_tracker      P0 arbitration, P2 decision table, P3 commit, flow plans,
                step schedulers, replay FIFO and parking lists
th_sf           SF tag banks with SECDED, lookup, victim choice, tag sweep
th_slc          SLC tag banks with PLRU, partition masks, allocation, data
                banks with SECDED and poison, in-order data command queue
th_snoop        Snoop fan-out at one flit per cycle, forwarding snoops ahead
                of multicast with one reserved credit, response gathering
th_dbuf         One line buffer per tracker, eight 64-bit word lanes with a
                rank per byte, zero fill, cancel and poison
th_atomic       Operand store of 16 slots and a three-stage ALU
th_excl         SF-based pass or fail, 64-entry non-snoopable monitor
th_mem          64-entry downstream table, write-back pool, DMT, DWT,
                ReadNoSnpSep, persist CMOs, subordinate responses
th_regs         APB4 registers, configuration, maintenance, error log,
                interrupt
th_rsp_route,   Inbound response and data steering by TxnID space
th_dat_route
th_rsp_tx,      Outbound response and data arbitration onto the links
th_dat_tx
==============  ==============================================================

2. Main Pipeline
================

2.1 Stages
----------

The stages and their timing are given in the following table. Every stage
fits one 2.22 ns cycle at the slow corner.

=====  =======================================================================
Stage  Work
=====  =======================================================================
P0     th_tracker picks one candidate and drives the SF and SLC P0 valid and
       address combinationally. th_sf and th_slc start the tag RAM read in
       the same cycle. A bank that reports a block (its write buffer must
       drain) is not launched into
P1     RAM outputs valid. SECDED syndromes and per-way tag compare in
       parallel. Hazard CAM and exclusive monitor compare. Results registered
       into P2
P2     Decision table on opcode, SF state, SLC state, hazard, locked ways,
       exclusive result and victim resources. Lock masks, the inherited way
       record, the partition group and the SF victim address are
       combinational within P2
P3     The registered decision drives every commit: tag rows into the bank
       write buffers, hazard insert, victim hand-off, plan write, SLC data
       command and forwarding snoop hand-off
=====  =======================================================================

Candidates at P0 are the ingress head, the replay FIFO (woken waiters,
unparked passes and scrub replays) and the maintenance command. They are
served round-robin, and the ingress head gets at least every other slot
while it has a request. An idle pipeline launches a request in the cycle it
is allocated.

2.2 Same-set interlock
----------------------

No pass is launched at P0 while a pass in P1 to P3, or a bank write buffer,
holds the same SF set or the same SLC set. A pass therefore always reads tags
that contain every earlier decision, and the hazard CAM always sees every
earlier owner of the line, so there is no forwarding path. Each bank write
buffer holds one row and drains on the first cycle its bank is not read.

2.3 Victims and locked ways
---------------------------

Every hazard entry records the SF set and way and the SLC set and way of its
line. P1 turns the set matches of the other lines into locked-way masks for
the pass's SF and SLC sets. The masks exclude ways recorded by entries of the
pass's own line, so that a woken pass is never locked out by its own chain,
and a pass that misses in the SF while holding an inherited record allocates
the recorded way. The SF then picks an unlocked invalid way, else a
pseudo-random unlocked way, and parks the pass if every way is locked. The
SLC picks an unlocked invalid way within the partition mask, else the PLRU
unlocked way in the mask, and otherwise does not allocate.

A valid SF victim gets an internal tracker at P3, which becomes owner of the
victim line. At P2 the victim's line address is also compared with every
write-back entry on a second, write-back-only port of th_hazard. On a match
the victim tracker starts as a waiter behind that entry, which completes
without needing any other transaction. A dirty SLC victim gets a write-back
entry at P3. Its data is read from the data bank ahead of any write to the
way, and the entry holds the address in the hazard table until the
subordinate has accepted the write and the data has been sent.

2.4 Parking, scrub and replay
-----------------------------

A pass that lacks an internal tracker, a write-back entry or an unlocked SF
way parks on that resource's list without writing any state. A freed
resource is reserved for the oldest parked pass, which then enters the
replay FIFO. A pass that sees a nonzero syndrome in any tag word writes the
corrected row back and replays. The replay carries a flag and decides on the
corrected words even if the syndrome repeats, which is then logged as a hard
error, so a stuck bit cannot livelock a set.

3. Plans and Data Path
======================

The P3 decision writes a plan into the tracker: the steps still to run and
what each waits for. The steps are snoop, downstream read, downstream write
(with or without DWT), persist CMO, SLC data read, SLC data write, atomic
compute, each response to the requester, wait for write data, wait for
CompAck and the stash snoop of WriteUniqueFullStash. Each step has a
scheduler that picks ready entries round-robin, one per resource per cycle.
A tracker frees itself, releases its hazard entry and clears its line buffer
when its plan is empty. The buffer is cleared on every free, not only when
the tracker owned its line, because a flow answered with an error may still
have taken write data.

Two plan rules carry correctness. At P3 the SLC dirty bit is set on every
SLC copy that the plan may update with snooped dirty data (the SF victim's
SLC copy, the DCT fallback target), even if the snoop later returns clean,
at the cost of at most one redundant write-back. A copy-back plan decides on
the state in its data: with state I an existing SLC copy is kept unchanged
and a newly allocated way is filled by a downstream read before it is
written, so an allocated way never receives leftover bytes.

th_dbuf holds one line per tracker in flip-flops, because the macros have no
write mask. Every byte carries a rank, and a source writes a byte only if
its rank is at least the stored one. The ranks, highest first, are requester
data (zero fill and atomic results included), snooped dirty data, SLC data
and memory data. The buffer has two write ports (rx_dat, and SLC read data or
the atomic result) and two read ports (tx_dat, and SLC write data or the
old line for the atomic ALU). Atomic write data goes to the operand store in
th_atomic, and InitialData is taken from the old line before the result is
written. Zero writes fill the buffer with zeros at requester rank at P3.

An atomic takes one of the 16 operand slots of th_atomic at P3, and a pass
that finds none parks on the atomic list, which is woken whenever a result
leaves th_atomic. The plan orders the atomic steps as follows:

* The old line is assembled from snoop data, the SLC read issued at P3 or,
  on a miss, a memory read. The memory read is added by the snoop result only
  when the snoops did not return the whole line.
* CompData is sent once the old line and the operand are in. The line
  buffer is read as the flit is granted, so the old value is captured before
  any result can be written.
* The execute is picked only after CompData has left. The pick is
  registered before it reaches th_atomic, so the 128-way choice and the
  execute queue sit in separate cycles.
* The SLC or downstream write of the result follows the atomic's done event.

A snoopable exclusive store passes or fails at P2 from the SF presence of the
requester, and a failing MakeReadUnique is decided as a ReadShared. The LPID
monitor is read at P1 and updated at P3: a committed ReadNoSnp with Excl sets
its entry, and every committed pass that writes the line clears the entries
of the other LPIDs. A copy-back pass instead marks those entries with its
tracker, because only dirty data clears them. Its data then clears the
marked entries (UC_PD or SD_PD) or unmarks them (clean or I) two cycles after
it arrives, well before the copy-back releases its line.

The downstream table entry, not the tracker, names every downstream
transaction (TxnID 0x80 plus its index). It points to its tracker or
write-back entry and is freed only after the last subordinate response
(Comp, ReadReceipt, CompCMO, Persist) and, for DMT, the requester's CompAck,
so a late response can never reach a reused tracker.

4. Storage
==========

The tag arrays are split into four banks by the low two set-index bits, and
each bank is a single-port RAM behind ``th_ram_sp``. Tag widths follow the
set count of the build. SECDED protects every tag entry, and the poison bit
of each data word is encoded with its data (65 bits with 8 check bits). The
entry formats are given in the following table.

================  ============================  ===============================
Array             Full build                    Reduced build
================  ============================  ===============================
SF entry          76 bits: tag PA[47:18],       79 bits: tag PA[47:15], same
                  presence 32, owner valid,     fields, 8 check bits
                  owner 5, 8 check bits
SF row            16 entries, 4,096 sets        16 entries, 512 sets
SLC tag entry     40 bits: tag PA[47:17],       43 bits: tag PA[47:14], valid,
                  valid, dirty, 7 check bits    dirty, 7 check bits
SLC tag row       16 entries plus 15 PLRU       16 entries plus 15 PLRU bits,
                  bits, 2,048 sets              256 sets
SLC data row      584 bits: 8 words of 64       Same
                  data, 1 poison, 8 check bits
Write-back pool   32 rows of 584 bits, whole    16 rows
                  line writes only
================  ============================  ===============================

The PLRU bits carry no ECC, because a flipped bit only changes a victim
choice. The data banks serve their commands in issue order, and at most one
data read and one data write per cycle cross all four banks.

4.1 Array layout for testbench access
-------------------------------------

Testbenches read and flip the arrays through the behavioural array ``mem``
of each ``th_ram_sp`` instance. A set is held in bank ``set[1:0]`` at row
``set >> 2``. Every packed structure below lists its fields from the most
significant end, and way ``w`` of a row occupies bits
``[w*W +: W]`` for an entry of ``W`` bits. The arrays are given in the
following table.

=====================  ===============================================  ===================================
Array                  Instance path below ``th_home``                  Row contents
=====================  ===============================================  ===================================
SF tags                ``u_sf.u_array.g_bank[b].u_ram.mem[row]``        16 entries of {check, tag,
                                                                        presence[31:0], owner valid,
                                                                        owner[4:0]}
SLC tags               ``u_slc.u_array.g_bank[b].u_ram.mem[row]``       {PLRU[14:0], 16 entries of
                                                                        {check, tag, valid, dirty}}
SLC data               ``u_slc.u_data.g_bank[b].u_ram.mem[{row,way}]``  8 words of {check[7:0], poison,
                                                                        data[63:0]}, word 0 at the least
                                                                        significant end
=====================  ===============================================  ===================================

An SF entry is valid when its presence vector is nonzero. The tag is the line
address above the set index. A row written at P3 waits in the bank's
one-entry write buffer (``u_array.wbuf_valid_r[b]``, ``wbuf_row_r[b]`` and
``wbuf_data_r[b]``) until the bank is idle, so a check that reads a row must
take the buffered copy when the buffer holds that row. Once the slice has
been idle for a few cycles every buffer has drained.

5. Ordering and Flow Control
============================

th_hazard holds one address per tracker and per write-back entry, with the
state owner or waiter, a next pointer, a tail flag and the way record. A
matching pass links behind the tail without touching the tags. When an owner
frees, its first waiter becomes owner at once, inherits the record and enters
the replay FIFO. An ordered write gets DBIDRespOrd when it becomes owner and
holds the line until its CompAck. A write that the slice sends itself
releases its line once the subordinate's DBIDResp has arrived and the data
has been sent, and a DWT write at the subordinate's Comp.

Deadlock freedom rests on four rules:

* Requests can always be retried, so rx_req never blocks another channel.
* Every inbound response and data flit has its sink reserved before the
  message that causes it is sent, so rx_rsp and rx_dat drain at one flit per
  cycle.
* Clusters answer snoops without waiting on their own requests.
* Victim flows never wait on a transaction that could wait on them, and
  parked passes are woken with their resource reserved.

6. Budgets
==========

The latency paths are given in the following table, where cycle 0 is the
cycle the request flit is valid on rx_req.

=======  ==================================  =================================
Cycle    SLC read hit                        DCT forwarding snoop
=======  ==================================  =================================
0        Flit captured in the receive        Same
         buffer
1        Decode, tracker allocation          Same
2 to 5   P0 to P3                            P0 to P3, snoop handed to
                                             th_snoop's priority slot
6        Data bank read, SECDED correction   Snoop flit formed and registered
7        Line buffer write                   Snoop flit valid (target 8)
8 to 10  Line buffer read, tx_dat
         arbitration, flit valid (target
         14)
=======  ==================================  =================================

Throughput is one pass per cycle. Each pass needs at most one tag read and
one tag write in its bank, and the write buffers absorb the writes unless two
fall on cycles that bank is read. The data channels carry one line per cycle
each way. With 64 downstream entries and a mean subordinate latency of 90
cycles, traffic that reaches memory is held to about 0.71 lines per cycle by
Little's law, so the 0.85 target is met by SLC-served traffic. 128 trackers
held for about 110 cycles each support about 1.16 transactions per cycle. A
write-back entry lives about 20 cycles, so 32 entries carry more than one
dirty victim per cycle.

The widest logic per stage is a 128-entry 42-bit CAM compare, a 76-bit SECDED
syndrome beside a 30-bit tag compare, a 128-way round-robin pick or a 64-bit
add. The atomic ALU takes three stages, and AtomicCompare at 32 bytes
compares 16 bytes.

7. Configuration
================

The two builds are set by top-level parameters, as given in the following
table. Every other parameter keeps its full value in the reduced build.

===================  =========  =======  =====================================
Parameter            Full       Reduced  Notes
===================  =========  =======  =====================================
SLICE_ID             0 to 15    0        Only difference between instances
NUM_TRACKERS         128        32       Also the number of line buffers
INTERNAL_TRACKERS    16         4        Never given to requests
WB_ENTRIES           32         16       Write-back pool
SF_SETS              4,096      512      16 ways, 65,536 or 8,192 entries
SLC_SETS             2,048      256      16 ways, 2 MiB or 256 KiB
MEM_OUTSTANDING      64         64       Downstream table
TAG_BANKS            4          4
DATA_BANKS           4          4
Receive buffers      8          8        Per channel
Transmit credits     15         15       Per channel
Atomic slots         16         16
Exclusive monitor    64         64       One entry per LPID
===================  =========  =======  =====================================

After reset the tag sweep clears every row, four banks in parallel, in 1,024
cycles (full) or 128 cycles (reduced). P0 launches nothing and no credits are
issued until it ends.

8. Unit Interfaces
==================

The unit port lists in ``rtl/`` are the interfaces. Their groups are given
in the following table.

==============  ==============================================================
Unit            Port groups
==============  ==============================================================
th_ingress      rx_req link, accepted request to P0 with its tracker index,
                tracker frees, internal allocation at P2, tx_rsp requests
                (RetryAck, PCrdGrant, error responder), dropped error data
th_sf, th_slc   P0 launch with bank blocks and write-buffer sets, P2 lookup
                and allocation results, P3 commit. th_slc adds the SF victim
                copy lookup, data commands, line buffer and write-back pool
                data
th_hazard       P1 compare, P2 match, tail, own record and lock masks, P2
                victim address, P3 insert, victim and write-back entry
                insert, releases and wake-ups
th_tracker      All of the above from the other side, plus snoop commands,
                downstream commands and events, line buffer control, atomic
                slots, CompAck and write data events, tx_rsp and tx_dat
th_snoop        Snoop command from P3, tx_snp link, gathered result per
                tracker
th_mem          Downstream commands, write-back pool, tx_req link,
                subordinate responses and data, events per tracker
th_dbuf         Clear, zero fill, two write ports and two read ports
th_atomic       Slot allocation, operand data, execute, line buffer access
th_excl         P1 lookup, P2 pass or fail, P3 monitor update
th_regs         APB4, configuration, maintenance command, errors, counters
==============  ==============================================================
