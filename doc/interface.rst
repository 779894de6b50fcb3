=====================================
Tenorite-HN Slice Interface
=====================================

The slice is the home node for one sixteenth of physical memory. It
serializes every request to the lines it owns, keeps an inclusive snoop
filter (SF) over the 32 cluster caches, holds a system-level cache (SLC) and
issues reads and writes to the memory subordinates. Everything in this
document is seen at the ports and registers, and a testbench built from it
needs no knowledge of the RTL. The flit layouts and opcode values are the
slice's own and claim conformance to no published standard.

Two reference documents supply the transaction set and message names:
"CHI write transaction flows" (immediate, write-zero, copy-back, combined
write-plus-CMO and persist flows) and "Part 3: CHI transaction types and
flows" (reads, DMT, DCT, separate responses, byte enables, DWT, atomics,
dataless requests, CMOs and exclusives). Where this document fixes a
sequence that differs from them, the difference is listed in section 10.

1. Ports and Link Layer
=======================

1.1 Clock and reset
-------------------

All ports, including APB4, are synchronous to ``i_clk`` (450 MHz target).
``i_rst_n`` is a synchronous active-low reset and the slice has no other
reset domain, so a reset always covers the whole slice, its registers
included.

A reset drops every transaction in flight without a response. Link partners
(mesh, cluster caches and subordinates) must be reset together with the
slice, because the slice forgets every credit it has given or received.
``i_rst_n`` is registered at the port and again beside each unit, so the
logic behind the ports enters and leaves reset two cycles after the port. No
port accepts a transfer while the logic behind it is in reset or
initializing. In the rules below, cycle 0 is the first rising edge that
samples ``i_rst_n`` high:

* While ``i_rst_n`` is low, and in cycles 0 and 1, every ``o_*_lcrdv`` and
  ``o_*_flitv`` output, ``o_pready`` and ``o_irq`` are low, so APB4
  transfers are not completed. This holds for a reset of any length, one
  cycle included.
* A transmit credit that a partner returns in cycle 0 or 1 is kept and
  counted from cycle 2, and a credit returned while ``i_rst_n`` is low is
  not counted.
* From cycle 2 the slice invalidates every tag row in a sweep of 1,024
  cycles (full build) or 128 cycles (reduced build), which ends at cycle
  1,025 or 129. No receive credit is issued and no request is taken into the
  pipeline up to that cycle.
* The first credit on each receive channel appears no later than cycle 1,034
  (full) or 138 (reduced). The remaining seven credits follow one per cycle.
* APB4 accesses are accepted from cycle 2. A set/way maintenance command
  written during the sweep is held behind the busy bit until the sweep ends.

1.2 Port list
-------------

The ports are listed in the following table. Flit widths are given in
section 2. Every channel port has a one-bit flit valid, the flit itself and a
one-bit link credit return in the opposite direction.

=====================  =========  =====  =====================================
Port                   Direction  Width  Description
=====================  =========  =====  =====================================
``i_clk``              in         1      Clock
``i_rst_n``            in         1      Synchronous reset, active low
``i_rx_req_flitv``     in         1      Request from a cluster valid
``i_rx_req_flit``      in         127    Request flit
``o_rx_req_lcrdv``     out        1      Request link credit to the mesh
``o_tx_req_flitv``     out        1      Request to a subordinate valid
``o_tx_req_flit``      out        127    Request flit
``i_tx_req_lcrdv``     in         1      Request link credit from the mesh
``o_tx_snp_flitv``     out        1      Snoop to a cluster valid
``o_tx_snp_flit``      out        90     Snoop flit
``i_tx_snp_lcrdv``     in         1      Snoop link credit from the mesh
``i_rx_rsp_flitv``     in         1      Response from a cluster or subordinate
``i_rx_rsp_flit``      in         48     Response flit
``o_rx_rsp_lcrdv``     out        1      Response link credit to the mesh
``o_tx_rsp_flitv``     out        1      Response from the slice valid
``o_tx_rsp_flit``      out        48     Response flit
``i_tx_rsp_lcrdv``     in         1      Response link credit from the mesh
``i_rx_dat_flitv``     in         1      Data from a cluster or subordinate
``i_rx_dat_flit``      in         634    Data flit
``o_rx_dat_lcrdv``     out        1      Data link credit to the mesh
``o_tx_dat_flitv``     out        1      Data from the slice valid
``o_tx_dat_flit``      out        634    Data flit
``i_tx_dat_lcrdv``     in         1      Data link credit from the mesh
``i_psel``             in         1      APB4 select
``i_penable``          in         1      APB4 enable
``i_pwrite``           in         1      APB4 write
``i_paddr``            in         12     APB4 byte address
``i_pwdata``           in         32     APB4 write data
``i_pstrb``            in         4      APB4 write strobes
``i_pprot``            in         3      APB4 protection, ignored
``o_prdata``           out        32     APB4 read data
``o_pready``           out        1      APB4 ready
``o_pslverr``          out        1      APB4 error
``o_irq``              out        1      Level interrupt, see section 8
=====================  =========  =====  =====================================

1.3 Link layer
--------------

Each channel carries at most one flit per cycle. A sender may drive a flit
only while it holds a credit, and spends one credit per flit. The rules are
given in the following table.

=============================  ===============================================
Item                           Rule
=============================  ===============================================
Receive buffer                 8 flits on each of rx_req, rx_rsp and rx_dat
Credit return                  One ``lcrdv`` pulse per cycle at most, each
                               pulse is one credit, returned as a buffer slot
                               frees
Transmit credit counter        Holds up to 15 credits per channel. A partner
                               must never have more than 15 credits
                               outstanding to the slice
Credits after reset            The slice holds no transmit credit. Partners
                               return credits after reset as they see fit
Delivery order                 In order between one source and one target on
                               one channel. No order across channels
rx_rsp and rx_dat              Always drain at one flit per cycle, because
                               every inbound response and data flit has a
                               sink reserved before the message that causes it
rx_req                         May stall when the request path is busy, but
                               never blocks another channel
=============================  ===============================================

2. Flits and Fields
===================

2.1 Flit layouts
----------------

Each flit is a packed vector with the first field listed at the most
significant end. Every field is an unsigned binary value. The request flit is
127 bits wide and is laid out as in the following table.

================  =====  ==========  =========================================
Field             Width  Bits        Use
================  =====  ==========  =========================================
TgtID             7      [126:120]   Destination node
SrcID             7      [119:113]   Sending node
TxnID             8      [112:105]   Transaction ID of the sender
ReturnNID         7      [104:98]    Downstream only, node that receives data
                                     or DBIDResp (DMT, DWT)
ReturnTxnID       8      [97:90]     Downstream only, TxnID used toward
                                     ReturnNID, or the issuer when ReturnNID
                                     is the slice (2.9)
StashNID          7      [89:83]     Stash target
StashNIDValid     1      [82]        StashNID is meaningful
Opcode            7      [81:75]     Request opcode, table 2.2
Size              3      [74:72]     log2 of the byte count, 0 to 6
Addr              48     [71:24]     Byte address
SnpAttr           1      [23]        Carried, not used by the slice
Order             2      [22:21]     Nonzero marks an ordered write
PCrdType          1      [20]        Always 0
AllowRetry        1      [19]        1 on a first send, 0 on a re-send that
                                     uses a granted credit
ExpCompAck        1      [18]        Requester will send CompAck
Excl              1      [17]        Exclusive access
DoDWT             1      [16]        Downstream only, direct write transfer
MemCacheable      1      [15]        Carried, not used by the slice
MemAllocate       1      [14]        Carried, not used by the slice
MemDevice         1      [13]        Carried, not used by the slice
MemEWA            1      [12]        Carried, not used by the slice
LPID              6      [11:6]      Logical processor, {cluster, core}
QoS               4      [5:2]       QoS, class is QoS[3:2]
PGroup            2      [1:0]       SLC partition group
================  =====  ==========  =========================================

The response flit is 48 bits wide and is laid out as in the following table.

================  =====  ==========  =========================================
Field             Width  Bits        Use
================  =====  ==========  =========================================
TgtID             7      [47:41]     Destination node
SrcID             7      [40:34]     Sending node
TxnID             8      [33:26]     Transaction ID, table 2.9
Opcode            5      [25:21]     Response opcode, table 2.3
RespErr           2      [20:19]     Table 2.6
Resp              3      [18:16]     Cache state, table 2.7
FwdState          3      [15:13]     State forwarded, SnpRespFwded only
DBID              8      [12:5]      Data buffer ID, table 2.9
PCrdType          1      [4]         Always 0
QoS               4      [3:0]       QoS, PCrdGrant names its class here
================  =====  ==========  =========================================

The snoop flit is 90 bits wide and is laid out as in the following table.

================  =====  ==========  =========================================
Field             Width  Bits        Use
================  =====  ==========  =========================================
TgtID             7      [89:83]     Snooped cluster
SrcID             7      [82:76]     The slice
TxnID             8      [75:68]     Tracker index of the slice
FwdNID            7      [67:61]     Requester node, or the slice (2.9)
FwdTxnID          8      [60:53]     Requester TxnID, or 0 (2.9)
Opcode            5      [52:48]     Snoop opcode, table 2.4
Addr              42     [47:6]      Line address, PA[47:6]
RetToSrc          1      [5]         Always 0
DoNotGoToSD       1      [4]         1 on every non-forwarding snoop
QoS               4      [3:0]       QoS of the transaction
================  =====  ==========  =========================================

The data flit is 634 bits wide and carries a whole line, so there are no
beats. Byte n of the line (address offset n) is Data[8n+7:8n] and is
enabled by BE[n]. Poison bit w covers bytes 8w to 8w+7. The layout is given
in the following table.

================  =====  ==========  =========================================
Field             Width  Bits        Use
================  =====  ==========  =========================================
TgtID             7      [633:627]   Destination node
SrcID             7      [626:620]   Sending node
TxnID             8      [619:612]   Transaction ID, table 2.9
HomeNID           7      [611:605]   The slice, on CompData and DataSepResp
Opcode            4      [604:601]   Data opcode, table 2.5
RespErr           2      [600:599]   Table 2.6
Resp              3      [598:596]   Cache state, table 2.7
DBID              8      [595:588]   Where CompAck goes, table 2.9
QoS               4      [587:584]   QoS of the transaction
Poison            8      [583:576]   One bit per 64-bit word
BE                64     [575:512]   Byte enables
Data              512    [511:0]     Line data, little-endian
================  =====  ==========  =========================================

2.2 Request opcodes
-------------------

Every request opcode is listed in the following table with the sizes it
allows. A request whose opcode is missing from the table, or whose size or
address breaks the rule in its row, is malformed (section 3). "Line" means
Size = 6 and Addr[5:0] = 0. "Aligned" means the address is a multiple of the
byte count.

======  ====================================  =================================
Value   Opcode                                Size and address
======  ====================================  =================================
0x00    ReadNoSnp                             1 to 64 bytes, aligned
0x01    ReadOnce                              1 to 64 bytes, aligned
0x02    ReadOnceCleanInvalid                  1 to 64 bytes, aligned
0x03    ReadOnceMakeInvalid                   1 to 64 bytes, aligned
0x04    ReadClean                             Line
0x05    ReadNotSharedDirty                    Line
0x06    ReadShared                            Line
0x07    ReadUnique                            Line
0x08    ReadPreferUnique                      Line
0x09    MakeReadUnique                        Line
0x0A    ReadNoSnpSep                          Sent downstream only, malformed
                                              from a cluster
0x10    CleanUnique                           Line
0x11    MakeUnique                            Line
0x12    Evict                                 Line
0x13    StashOnceUnique                       Line
0x14    StashOnceShared                       Line
0x18    CleanShared                           Line
0x19    CleanSharedPersist                    Line
0x1A    CleanSharedPersistSep                 Line
0x1B    CleanInvalid                          Line
0x1C    MakeInvalid                           Line
0x20    WriteNoSnpPtl                         1 to 64 bytes, aligned
0x21    WriteNoSnpFull                        Line
0x22    WriteUniquePtl                        1 to 64 bytes, aligned
0x23    WriteUniqueFull                       Line
0x24    WriteNoSnpZero                        Line
0x25    WriteUniqueZero                       Line
0x26    WriteUniqueFullStash                  Line
0x28    WriteBackPtl                          Line
0x29    WriteBackFull                         Line
0x2A    WriteCleanFull                        Line
0x2B    WriteEvictFull                        Line
0x2C    WriteEvictOrEvict                     Line
0x30    WriteNoSnpFullCleanSh                 Line
0x31    WriteNoSnpFullCleanInv                Line
0x32    WriteNoSnpFullCleanShPerSep           Line
0x33    WriteNoSnpPtlCleanSh                  1 to 64 bytes, aligned
0x34    WriteNoSnpPtlCleanInv                 1 to 64 bytes, aligned
0x35    WriteNoSnpPtlCleanShPerSep            1 to 64 bytes, aligned
0x36    WriteUniqueFullCleanSh                Line
0x37    WriteUniqueFullCleanShPerSep          Line
0x38    WriteUniquePtlCleanSh                 1 to 64 bytes, aligned
0x39    WriteUniquePtlCleanShPerSep           1 to 64 bytes, aligned
0x3A    WriteBackFullCleanSh                  Line
0x3B    WriteBackFullCleanInv                 Line
0x3C    WriteBackFullCleanShPerSep            Line
0x3D    WriteCleanFullCleanSh                 Line
0x3E    WriteCleanFullCleanShPerSep           Line
0x40    AtomicStore, operation in bits [2:0]  1, 2, 4 or 8 bytes, aligned
  to
0x47
0x48    AtomicLoad, operation in bits [2:0]   1, 2, 4 or 8 bytes, aligned
  to
0x4F
0x50    AtomicSwap                            1, 2, 4 or 8 bytes, aligned
0x51    AtomicCompare                         2, 4, 8, 16 or 32 bytes (compare
                                              and swap data together),
                                              address aligned to half the size
======  ====================================  =================================

The atomic operation in opcode bits [2:0] is encoded as in the following
table. Signed operations treat the operand as two's complement of the
operand size.

=====  =========  ============================================================
Value  Operation  New value
=====  =========  ============================================================
0      ADD        old + operand, modulo the operand size
1      CLR        old AND NOT operand
2      EOR        old XOR operand
3      SET        old OR operand
4      SMAX       signed maximum of old and operand
5      SMIN       signed minimum of old and operand
6      UMAX       unsigned maximum of old and operand
7      UMIN       unsigned minimum of old and operand
=====  =========  ============================================================

2.3 Response opcodes
--------------------

The response opcodes are listed in the following table.

======  ===================  ============  ====================================
Value   Opcode               Sent by       Meaning
======  ===================  ============  ====================================
0x01    SnpResp              cluster       Snoop answered, no data
0x02    SnpRespFwded         cluster       Data forwarded to the requester
0x03    CompAck              cluster       Completion seen by the requester
0x04    RetryAck             slice         Request not accepted, wait for
                                           PCrdGrant
0x05    Comp                 slice, sub.   Completion
0x06    CompDBIDResp         slice, sub.   Completion and write buffer
0x07    DBIDResp             slice, sub.   Write buffer ready
0x08    DBIDRespOrd          slice         Write buffer ready, ordered write
                                           now serialized
0x09    PCrdGrant            slice         Credit for one re-sent request
0x0A    ReadReceipt          subordinate   Read finished, after its data
0x0B    RespSepData          slice         Read accepted, data follows from
                                           the subordinate
0x0C    CompCMO              slice, sub.   Maintenance part complete
0x0D    Persist              slice, sub.   Data is at the point of persistence
0x0E    CompPersist          slice, sub.   CompCMO and Persist together
0x0F    CompStashDone        none          Not used
0x10    StashDone            none          Not used
======  ===================  ============  ====================================

2.4 Snoop opcodes
-----------------

The snoop opcodes are listed in the following table with the responses that
a cluster may give. "PD" marks dirty data handed to the slice. A cluster
with a copy-back in flight answers every snoop other than SnpMakeInvalid and
the stash snoops as if it held the line in I, returning its dirty copy-back
data as SnpRespData with Resp I_PD when it has some (section 5).

======  ======================  =============================================
Value   Opcode                  Allowed responses and final snoopee state
======  ======================  =============================================
0x01    SnpShared               SnpResp SC or I, SnpRespData SC, SC_PD, I or
                                I_PD. Never keeps SD (DoNotGoToSD is 1)
0x02    SnpClean                As SnpShared
0x03    SnpOnce                 Snoopee keeps its state. SnpResp with its
                                state, or SnpRespData UC, SC, SD or I without
                                PD, or SnpResp I. With a copy-back in flight
                                also SnpRespData I_PD. A snoopee holding the
                                line UD or SD answers with SnpRespData
0x04    SnpNotSharedDirty       As SnpShared
0x05    SnpUnique               SnpResp I, SnpRespData I or I_PD,
                                SnpRespDataPtl I_PD
0x07    SnpCleanShared          SnpResp UC, SC or I, SnpRespData UC_PD,
                                SC_PD or I_PD, SnpRespDataPtl I_PD. A
                                snoopee holding the line UD or SD answers
                                with data (PD)
0x08    SnpCleanInvalid         As SnpUnique
0x09    SnpMakeInvalid          SnpResp I only
0x11    SnpSharedFwd            Forwards CompData SC to FwdNID and answers
                                SnpRespFwded (Resp SC or SD, FwdState SC),
                                or does not forward and answers SnpResp I or
                                SnpRespData I_PD
0x12    SnpCleanFwd             As SnpSharedFwd
0x13    SnpOnceFwd              Forwards CompData I and keeps its state
                                (SnpRespFwded, FwdState I), or SnpResp I, or
                                SnpRespData I_PD
0x14    SnpNotSharedDirtyFwd    As SnpSharedFwd
0x15    SnpUniqueFwd            Forwards CompData UC (clean) or UC_PD
                                (dirty) and goes to I (SnpRespFwded Resp I),
                                or SnpResp I, or SnpRespData I_PD
0x1A    SnpStashUnique          SnpResp with the snoopee's state, no change
0x1B    SnpStashShared          As SnpStashUnique
======  ======================  =============================================

SnpPreferUnique (0x06), SnpPreferUniqueFwd (0x16), SnpUniqueStash (0x18)
and SnpMakeInvalidStash (0x19) are never sent.

2.5 Data opcodes
----------------

The data opcodes are listed in the following table.

======  ========================  ============================================
Value   Opcode                    Use
======  ========================  ============================================
0x1     CompData                  Read data to a requester, or subordinate
                                  read data to the slice
0x2     SnpRespData               Snoop response with the whole line
0x3     SnpRespDataPtl            Snoop response with partial dirty data
0x4     SnpRespDataFwded          Never sent to the slice
0x5     CopyBackWrData            Copy-back write data
0x6     NonCopyBackWrData         Immediate, atomic and downstream write data
0x7     NCBWrDataCompAck          NonCopyBackWrData with CompAck
0x8     WriteDataCancel           Write cancelled, no bytes enabled
0x9     DataSepResp               Subordinate data after RespSepData
======  ========================  ============================================

2.6 RespErr
-----------

RespErr is encoded as in the following table.

=====  =======  ==============================================================
Value  Name     Meaning
=====  =======  ==============================================================
0      OK       Normal. On an exclusive store, the store failed
1      EXOK     Exclusive store passed, or non-snoopable exclusive load
                monitored
2      DERR     Data error, the data is poisoned or unreliable
3      NDERR    Request not performed (malformed or bad source)
=====  =======  ==============================================================

2.7 Resp states
---------------

Resp carries a cache state, encoded as in the following table. On CompData
and CopyBackWrData, UC_PD stands for UD and SD_PD for SD handed over dirty.
On a snoop response, UC stands for UC or UD kept by the snoopee.

=====  =====  ================================================================
Value  Name   Meaning
=====  =====  ================================================================
0      I      Invalid
1      SC     Shared clean
2      UC     Unique clean
3      SD     Shared dirty, kept by the sender
4      I_PD   Invalid, dirty data passed
5      SC_PD  Shared clean, dirty data passed
6      UC_PD  Unique, dirty data passed (UD on CompData and copy-back data)
7      SD_PD  Shared dirty passed (SD on copy-back data)
=====  =====  ================================================================

The subordinate's Comp for a DWT write reports a cancellation in Resp: 0
means the data was written, 1 means the requester sent WriteDataCancel. Resp
is 0 on every other subordinate response.

2.8 Node IDs, QoS, LPID and partition group
-------------------------------------------

Node IDs are 7 bits, assigned as in the following table.

=============  ===============================================================
Node ID        Node
=============  ===============================================================
0 to 31        Clusters
32 to 47       Slices, 32 + SLICE_ID
48 to 55       DDR subordinates
56, 57         Persistent-memory subordinates
58 to 127      Unused. A request from any node other than 0 to 31 is refused
               (section 3)
=============  ===============================================================

The subordinate of a line is chosen from its address by the persistent-memory
windows and DDR interleave set in the register map (section 8).

The QoS class is QoS[3:2], and class 3 is the highest. It sets the retry
reservation (section 7) and is copied to every snoop, response and
downstream request of the transaction. Flows started by the slice itself
(back-invalidation, write-back, maintenance) use QoS 0xF.

LPID is {cluster[4:0], core}, so every core of the 32 dual-core clusters has
its own value. It selects the non-snoopable exclusive monitor entry.

PGroup selects one of the four SLC partition masks for any SLC way the
request allocates. It never restricts hits.

2.9 Transaction IDs
-------------------

The slice uses the ID values of the following table. The first two spaces do
not overlap, so that every inbound response and data flit indexes its sink
directly.

==============  ==============================================================
Value           Meaning
==============  ==============================================================
0x00 to 0x7F    Tracker index (0 to NUM_TRACKERS-1). Used as the DBID of every
                response and CompData the slice sends for a transaction, as
                the TxnID of every snoop and as the ReturnTxnID of a
                tracker's slice-bound downstream requests
0x80 to 0xBF    0x80 plus the downstream table index. Used as the TxnID of
                every downstream request, and therefore as the DBID in a
                subordinate's DMT CompData, so that the requester's CompAck
                reaches the downstream table
0xC0 to 0xDF    0xC0 plus the write-back entry (0 to WB_ENTRIES-1). Used only
                as the ReturnTxnID of a write-back, which writes down an SLC
                victim or a way cleaned by a set/way command (section 8)
0xFF            DBID of the error responder (section 3), in its Comp and
                CompDBIDResp alike
==============  ==============================================================

WB_ENTRIES is 32 in the full build and 16 in the reduced build, so the
write-back values end at 0xDF and 0xCF.

Each inbound response and data flit goes to the sink that its TxnID names,
whatever its SrcID, so write data sent to 0xFF reaches the error responder
from any node. A flit whose TxnID names no sink, or that its sink does not
take (for example a snoop response from a node that is not a cluster), is
dropped (section 3.2).

The field rules of every message are given in the following table. R is the
requester, H the slice, C a snooped cluster and S the subordinate.

===================  =====  ============  ============  =========================
Message              TgtID  TxnID         DBID          Other fields
===================  =====  ============  ============  =========================
R to H request       H      R's own       n/a           AllowRetry 1 on first send
H to R response      R      R's           tracker       RespErr, Resp
H to R RetryAck      R      R's           0             RespErr OK, Resp I, QoS
                                                        of the request
H to R PCrdGrant     R      0             0             RespErr OK, Resp I, QoS
                                                        {class, 2'b00}
H to R CompData      R      R's           tracker       HomeNID H, BE all ones
                                                        except atomics (4.10)
R to H write data    H      H's DBID      n/a           BE, Poison
R to H CompAck       H      DBID of the   n/a
                            completion
H to C snoop         C      tracker       n/a           FwdNID R and FwdTxnID R's
                                                        TxnID, or H and 0
C to H snoop resp.   H      snoop's       n/a
C to R DCT CompData  R      FwdTxnID      snoop TxnID   HomeNID H
H to S request       S      0x80+idx      n/a           ReturnNID, ReturnTxnID R's
                                                        TxnID or the issuer
S to H response      H      0x80+idx      S's own       Resp, RespErr
S to H CompData      H      0x80+idx      any           ReturnNID was H
S to R DMT CompData  R      R's           0x80+idx      HomeNID H, Resp UC
H to S write data    S      S's DBID      n/a           BE, Poison
===================  =====  ============  ============  =========================

A tracker serves one transaction at a time, from its pass to its release,
and every snoop and every response DBID of that transaction carry its index.
The internal trackers of section 7.1 are taken from the free trackers like
any other, so no index range is set aside for them.

FwdNID and FwdTxnID give the request that started the flow, as R sent it. A
snoop of a request carries R and R's TxnID, whether it forwards or not. A
snoop of an internal tracker (back-invalidation) carries the slice's own node
ID in FwdNID, 0 in FwdTxnID and QoS 0xF, whether it is sent at the pass or
deferred. The pair does not identify a transaction. Two back-invalidations
both carry the slice and 0, and a stash snoop, which follows Comp (section
4.7), can carry the same pair as a later request of R that reuses the TxnID.
The snoop's TxnID identifies the transaction. A cluster acts on FwdNID and
FwdTxnID only in a forwarding snoop, and always answers with the snoop's
TxnID.

A downstream request whose ReturnNID is R (DMT, ReadNoSnpSep, DWT) carries
R's TxnID in ReturnTxnID. A request whose ReturnNID is the slice carries its
issuer there instead, as given in the following table. The subordinate does
not use this value, because it answers the slice with the downstream TxnID.

============================================  ================================
Issuer                                        ReturnTxnID
============================================  ================================
Tracker k, of a request or internal           k
Write-back entry e, of an SLC victim or a     0xC0 + e
set/way clean
============================================  ================================

A tracker sends its downstream requests between its pass and its release,
so a slice-bound request with ReturnTxnID k belongs to the transaction that
holds tracker k when it is sent. Note that such a request can leave before
the first snoop or response that names the tracker, for example the write
down of a WriteNoSnpZero while its CompDBIDResp waits on tx_rsp. A
write-back is sent while no transaction holds the line (section 6.2), and it
is always a WriteNoSnpFull with QoS 0xF.

3. Request Checks and Errors
============================

3.1 Checks at intake
--------------------

Every request is checked in the following order as it leaves the request
receive buffer.

1. Source. A request whose SrcID is not a cluster (0 to 31) is refused.
2. Form. A request whose opcode is not in table 2.2, or whose Size or Addr
   breaks its row, is malformed.
3. Tracker. A good request gets a tracker, or RetryAck (section 4.13).

Refused and malformed requests never take a tracker, are never retried and
never change any cache, SF or SLC state. They are answered by the error
responder, one at a time in arrival order. While it is busy, a later refused
or malformed request waits at the head of the receive buffer, and every
request behind it waits too. The error responder answers with the following
messages.

=========================================  ===================================
Request                                    Answer
=========================================  ===================================
Opcode in table 2.2 that carries write     CompDBIDResp, RespErr NDERR, DBID
data (immediate writes except Zero,        0xFF. The write data (or
copy-backs except WriteEvictOrEvict,       WriteDataCancel) sent to DBID 0xFF
atomics)                                   is taken and dropped
Any other request                          Comp, RespErr NDERR, Resp I
=========================================  ===================================

The requester sends no CompAck after an error responder answer. Each event
is logged (bad source or malformed, with address and SrcID) and can raise
``o_irq``.

The error responder waits for the write data it is owed for at most 1,024
cycles, counted from the cycle after its CompDBIDResp is on tx_rsp. Data (or
WriteDataCancel) from the requester that is on rx_dat in any of those cycles
is taken. If none has arrived by then, the responder logs the request as
ERR_DATA_TIMEOUT and takes the next request, so a node that never sends its
data holds later refused and malformed requests, and the requests behind
them, for at most that long. Write data to DBID 0xFF that
arrives later is dropped like any other. If that node has another errored
write waiting for data by then, the late flit is taken as that write's data,
which has no effect because the data is dropped in both cases.

3.2 Error actions
-----------------

The action for each error case is given in the following table.

===========================  =================================================
Error                        Action
===========================  =================================================
Single-bit tag error (SF or  Corrected and written back, the request is
SLC)                         replayed on the corrected row and completes
                             normally. Logged as corrected. A repeat on the
                             replay is logged as a hard error
Double-bit tag error         The way is invalidated and the error logged as
                             uncorrectable with the line of the pass, which
                             names the set, interrupt. Coherence of that line
                             is lost
Single-bit data error (SLC   Corrected on read and logged
or write-back pool)
Double-bit data error        The word is returned with its poison bit set and
                             the poison stays with the line. Logged, interrupt
Poisoned write data          Poison is kept with the word in the SLC and sent
                             downstream with it. Not an error of the slice
Subordinate RespErr DERR or  Passed in the CompData or Comp of the requester
NDERR (Comp, CompData,       where one is still to be sent, logged. A persist
ReadReceipt, CompCMO,        CMO passes it in every CMO response still to be
Persist, CompPersist)        sent (Comp, CompCMO, CompPersist or Persist). An
                             allocating fill that returns an error is written
                             to the SLC with every poison bit set
WriteDataCancel from the     The requester's bytes have no effect, the flow
requester                    completes normally, logged
DWT cancel reported in the   The flow completes normally, logged
subordinate's Comp
Malformed request or bad     Section 3.1
source
Inbound response or data     Dropped and logged as ERR_UNEXPECTED with its
flit that names no sink      SrcID. The receive buffer keeps draining
Write data owed to the       The responder stops waiting after 1,024 cycles
error responder not sent     and serves the next request. Logged with the
                             request's address and SrcID (section 3.1)
===========================  =================================================

4. Transaction Flows
====================

4.1 How flows are built
-----------------------

A request passes the slice pipeline once. The pass reads the SF and SLC,
decides the whole flow and writes the final SF and SLC tag state. The flow
then runs as a plan of independent steps: snoops, downstream read, downstream
write, SLC data read and write, responses to the requester, wait for write
data and wait for CompAck. A snoop result may select between two prepared
steps (the DCT fallback), but never changes the SF or SLC tags. A step runs
as soon as what it waits for has arrived, so two steps with no dependence may
appear in either order at the ports. The tables below give one legal order
and state which orders are free.

Because tags never change after the pass, an SLC copy or way that the flow
may write with dirty data is marked dirty at the pass and stays dirty
whatever data arrives: the copy hit by a shared or once read that snoops an
owner, or by a CleanUnique, CleanShared, CleanInvalid,
WriteBackFullCleanInv, WriteBackFullCleanSh or WriteCleanFullCleanSh that
snoops, the copy hit or way allocated by every copy-back from a requester
that the SF lists, except WriteEvictFull, WriteEvictOrEvict and the persist
forms, and the SLC copy of an SF victim. Such a line is dirty in the SLC for the DWT rule of section
4.5 and is written down by a persistent CMO.

The line is held from the pass until the flow releases it (the "release"
column). A later request to the same line, from any source, waits until
then and sees every effect of the earlier one.

A message that a table places after another may leave in the same cycle as
that message, unless the table says otherwise. For example, Comp to R may
leave in the cycle the write data leaves for S, because S accepted the write
at its earlier DBIDResp.

The following terms are used in the flow tables.

=================  ===========================================================
Term               Meaning
=================  ===========================================================
R                  The requester
O                  The owner recorded by the SF, if it is not R
Others             Clusters listed in the SF presence vector other than R
S                  The subordinate of the line
SLC hit            The line is valid in the SLC, clean or dirty
Grant              Resp of the CompData or Comp sent to R
Memory read        Downstream ReadNoSnp with ReturnNID H, data to the slice
DMT                Downstream ReadNoSnp with ReturnNID R, CompData UC from S
Sep                Downstream ReadNoSnpSep with ReturnNID R
Write down         Downstream WriteNoSnpFull if all 64 bytes are valid,
                   otherwise WriteNoSnpPtl with the valid bytes enabled
=================  ===========================================================

Data from several sources is merged per byte with a fixed priority, highest
first: the requester's data (including zero fill and atomic results), dirty
snoop data, SLC data, memory data. The merge gives the same line in any
arrival order. A 64-bit word merged from several sources is poisoned if any
of them is. An SLC way allocated by a flow is always written with a whole
line, so bytes that no other source supplies are first read from memory. A
fill that returns an error is written with every poison bit set.

4.2 Reads
---------

The following table gives the decision for every read. Shared reads are
ReadClean, ReadNotSharedDirty and ReadShared. Unique reads are ReadUnique,
ReadPreferUnique and MakeReadUnique. Once reads are ReadOnce,
ReadOnceCleanInvalid and ReadOnceMakeInvalid, whose hints are not acted on.

==============  ===========================  ================  =============  =================
Read            SF state                     Snoops            Grant          Final SF
==============  ===========================  ================  =============  =================
Shared          No others                    none              UC             {R}, owner R
Shared          Others, no O                 none              SC             add R
Shared          O, DCT enabled               SnpSharedFwd,     SC             add R, owner O
                                             SnpCleanFwd or
                                             SnpNotShared-
                                             DirtyFwd to O
Shared          O, DCT disabled              SnpShared,        SC             add R, no owner
                                             SnpClean or
                                             SnpNotShared-
                                             Dirty to O
Unique          No others                    none              UC             {R}, owner R
Unique          O is the only other, DCT     SnpUniqueFwd to   UC or UD       {R}, owner R
                enabled                      O
Unique          Any other case with others   SnpUnique to      UC, or UD if   {R}, owner R
                                             every other       dirty data
                                                               returned
Once            No O                         none              I              unchanged
Once            O, DCT enabled               SnpOnceFwd to O   I              unchanged
Once            O, DCT disabled              SnpOnce to O      I              unchanged
ReadNoSnp       any                          none              I              unchanged
==============  ===========================  ================  =============  =================

A shared read from the cluster the SF records as owner is decided as if no
owner were recorded, and clears the owner field when others remain.

Data comes from the first source in this list that applies: the forwarding
owner (DCT), dirty or clean snoop data returned to the slice, the SLC, then
memory. A memory read uses DMT when all of the following hold, and otherwise
goes through the slice: DMT is enabled, the read does not allocate in the SLC,
R set ExpCompAck, the request is not a ReadNoSnp with Excl or a passing
MakeReadUnique with Excl, the grant is UC or I, the read is not a shared or
once read that snooped an owner, forwarding or not, and every snoop of the
flow has been answered. A once read or ReadNoSnp without ExpCompAck that
would use DMT uses Sep instead. Dirty data returned to a shared or once read
is written to the SLC copy if the line is an SLC hit, otherwise written down.
Dirty data returned to a unique read is handed to R with grant UD and not
written. A once read or ReadNoSnp served by DMT receives the subordinate's
CompData with Resp UC and keeps no copy, because its grant is I. A unique
read ends in the state of its grant, UC for CompData Resp UC and UD for Resp
UC_PD, and takes the CompData bytes. The exception is a MakeReadUnique
requester that still holds its copy dirty (SD or UD) when the CompData
arrives. It keeps its own bytes, which no other source holds, ignores the
CompData bytes and ends in UD. A MakeReadUnique requester that held its copy
SC therefore ends in UD when the owner's dirty data is passed to it, by DCT or
through the slice. A read allocates in the SLC only on a miss, only when its
class is enabled (section 8) and only when it sends no snoop. A read that
snoops can receive its line from the owner by DCT, which the slice never
sees. An allocated way is filled with the line the requester receives.

The release is at the last of: every snoop answered, CompData sent (or DMT
data known sent by ReadReceipt), every slice write accepted, and CompAck
received when R set ExpCompAck.

The sequence for a read served by the SLC is given in the following table.

====  ======  ========  ==============  ======================================
Step  From    To        Message         Key fields
====  ======  ========  ==============  ======================================
1     R       H         ReadShared      TxnID t, ExpCompAck 1
2     H       R         CompData        TxnID t, DBID k, Resp UC or SC
3     R       H         CompAck         TxnID k
====  ======  ========  ==============  ======================================

The sequence for a read with DMT is given in the following table. Steps 4 and
5 are in either order.

====  ======  ========  ==============  ======================================
Step  From    To        Message         Key fields
====  ======  ========  ==============  ======================================
1     R       H         ReadShared      TxnID t, ExpCompAck 1
2     H       S         ReadNoSnp       TxnID m = 0x80+idx, ReturnNID R,
                                        ReturnTxnID t, ExpCompAck 1
3     S       R         CompData        TxnID t, HomeNID H, DBID m, Resp UC
4     S       H         ReadReceipt     TxnID m, RespErr
5     R       H         CompAck         TxnID m
====  ======  ========  ==============  ======================================

The sequence for a read with DCT is given in the following table. Steps 3
and 4 are in either order, and step 5 follows step 3.

====  ======  ========  ==============  ======================================
Step  From    To        Message         Key fields
====  ======  ========  ==============  ======================================
1     R       H         ReadShared      TxnID t, ExpCompAck 1
2     H       O         SnpSharedFwd    TxnID k, FwdNID R, FwdTxnID t
3     O       R         CompData        TxnID t, HomeNID H, DBID k, Resp SC
4     O       H         SnpRespFwded    TxnID k, Resp SC or SD, FwdState SC
5     R       H         CompAck         TxnID k
====  ======  ========  ==============  ======================================

When the owner does not forward, the flow takes its fallback, given in the
following table. The SF and SLC tags are as decided at the pass.

=====================  =======================================================
Owner's answer         Fallback
=====================  =======================================================
SnpRespData I_PD or    Shared or once read: CompData from the slice with the
SnpRespDataPtl I_PD    grant (SC or I), merged over SLC or memory data as
                       needed, and the dirty data written to the SLC copy if
                       the line is an SLC hit, otherwise written down.
                       Unique read: CompData UD from the slice, nothing
                       written
SnpResp I              CompData from the SLC copy if the line is an SLC hit,
                       otherwise from memory. DMT is used under the usual
                       rule, so only a unique read fallback can use it
=====================  =======================================================

The sequence for a once read or ReadNoSnp without CompAck that misses the SLC
is given in the following table. Steps 3 and 4 are in either order. The
release is at step 5.

====  ======  ========  ==============  ======================================
Step  From    To        Message         Key fields
====  ======  ========  ==============  ======================================
1     R       H         ReadOnce        TxnID t, ExpCompAck 0
2     H       S         ReadNoSnpSep    TxnID m, ReturnNID R, ReturnTxnID t
3     H       R         RespSepData     TxnID t, DBID k, Resp I
4     S       R         DataSepResp     TxnID t, HomeNID H, Resp I
5     S       H         ReadReceipt     TxnID m, RespErr
====  ======  ========  ==============  ======================================

RespSepData is sent once the ReadNoSnpSep has left the slice, so it is on
tx_rsp in a later cycle than the ReadNoSnpSep is on tx_req.

A unique read with others present sends its snoops first and takes its data
only after every snoop is answered, as in the following table.

====  ======  ========  ==============  ======================================
Step  From    To        Message         Key fields
====  ======  ========  ==============  ======================================
1     R       H         ReadUnique      TxnID t, ExpCompAck 1
2     H       each C    SnpUnique       TxnID k
3     C       H         SnpResp or      TxnID k, Resp I or I_PD
                        SnpRespData
4     H or S  R         CompData        Resp UD if dirty data returned, else
                                        UC from the SLC, through the slice or
                                        by DMT
5     R       H         CompAck         TxnID k (m with DMT)
====  ======  ========  ==============  ======================================

4.3 Dataless requests
---------------------

Every dataless request is answered with one Comp, as given in the following
table. CleanUnique and MakeUnique require ExpCompAck and are released at
CompAck. The others are released when Comp is sent.

=================  ===================  ============  ===========  ===========
Request            Snoops               Dirty data    Comp Resp    Final SF
=================  ===================  ============  ===========  ===========
CleanUnique        SnpCleanInvalid to   To SLC copy   UC           {R}, owner
                   every other          if hit, else               R
                                        written down
MakeUnique         SnpMakeInvalid to    none          UC           {R}, owner
                   every other                                     R
Evict              none                 n/a           I            R removed
StashOnceUnique    SnpStashUnique to    n/a           I            unchanged
                   StashNID
StashOnceShared    SnpStashShared to    n/a           I            unchanged
                   StashNID
=================  ===================  ============  ===========  ===========

Comp is sent after every snoop of the flow is answered and any dirty data is
written (SLC written, or the downstream write accepted and its data sent). A
stash snoop is sent only when StashNIDValid is 1, StashNID is a cluster and
StashNID is not R. The stash target answers SnpResp and keeps its state. The
response flit has no data-pull field, so a target that wants the line sends
its own read. The SLC copy is unchanged by every dataless request. A
requester whose copy was invalidated while its CleanUnique was in flight ends
in I when the Comp arrives. The SF may still list it as owner, which keeps the
SF a superset.

4.4 Cache maintenance
---------------------

The slice is the point of coherence, so CleanShared, CleanInvalid and
MakeInvalid act on the cluster caches only and may leave dirty data in the
SLC. Persistent CMOs take every dirty copy down to the subordinate. The
requester must already hold the line clean (CleanShared forms) or invalid
(CleanInvalid and MakeInvalid) and is not snooped. The table below gives the
decision.

=======================  ===================  ===========================  =================
CMO                      Snoops to others     Dirty data                   Final SF and SLC
=======================  ===================  ===========================  =================
CleanShared              SnpCleanShared       To SLC copy if hit, else     SF unchanged
                                              written down
CleanSharedPersist,      SnpCleanShared       Snooped and SLC-dirty data   SF unchanged, SLC
CleanSharedPersistSep                         written down                 copy invalidated
CleanInvalid             SnpCleanInvalid      To SLC copy if hit, else     SF entry removed
                                              written down
MakeInvalid              SnpMakeInvalid       Dropped                      SF entry removed,
                                                                           SLC unchanged
=======================  ===================  ===========================  =================

CleanShared, CleanInvalid and MakeInvalid complete with one Comp when every
snoop is answered and any dirty data is written, as for the dataless
requests of section 4.3 (SLC written, or S's DBIDResp received and the data
flit sent to S). Comp may leave in the cycle of that data flit, never
before it. Every Comp, CompPersist and
Persist that ends a CMO carries Resp I, and RespErr OK unless the flow passes
on a subordinate error. The persistent CMOs send
CleanSharedPersistSep to S after the write of dirty data has been accepted
(or at once when there is none). CleanSharedPersist then completes with one
Comp after both CompCMO and Persist from S. CleanSharedPersistSep completes
with Comp once S has sent CompCMO and with Persist once S has sent Persist.
Comp is never sent after Persist, so when S's Persist arrives first, or both
are known before Comp leaves, R receives one CompPersist instead. The
sequence is given in the following table.

====  ======  ========  ======================  ==============================
Step  From    To        Message                 Key fields
====  ======  ========  ======================  ==============================
1     R       H         CleanSharedPersistSep   TxnID t
2     H       each C    SnpCleanShared          TxnID k
3     C       H         SnpResp or              TxnID k
                        SnpRespData
4     H       S         WriteNoSnpFull or Ptl   If dirty data exists, with
                                                DBIDResp, data and Comp as in
                                                section 4.14
5     H       S         CleanSharedPersistSep   TxnID m, after step 4 is
                                                accepted
6     S       H         CompCMO                 TxnID m
7     H       R         Comp                    TxnID t, DBID k
8     S       H         Persist                 TxnID m
9     H       R         Persist                 TxnID t
====  ======  ========  ======================  ==============================

S may send CompPersist in place of steps 6 and 8, in which case R receives
CompPersist in place of steps 7 and 9. The line is released at the last
response to R.

The persistent CMOs and the persist forms of section 4.9 run the same flow
for a line in DDR. Its subordinate answers CleanSharedPersistSep like a
persistent-memory subordinate, and R receives the same responses.

4.5 Immediate writes
--------------------

WriteNoSnp sends no snoops. WriteUnique (all forms) sends SnpCleanInvalid to
every other cluster listed in the SF. The requester must hold no copy, and
the final SF entry is removed (WriteUnique) or unchanged (WriteNoSnp). The
SLC copy is handled at the pass: a clean copy is invalidated, a dirty copy
stays and is updated in place with the merged line, and an allocating write
on a miss takes a way (default off).

The slice chooses DWT at the pass when all of the following hold: DWT is
enabled, the request carries data (not Zero), Order is 0, Excl is 0, the SF
records no owner other than R, the line is not dirty in the SLC and the write
does not allocate. Because dirty cluster data is always recorded by an owner,
a DWT write never meets snooped dirty data, so a cancelled DWT write loses
nothing. A DWT write is sent to S after every snoop is answered.

Without DWT the slice takes the data, merges it over any dirty snoop data
(SnpRespDataPtl included) and the SLC copy, and writes the result to the
dirty SLC copy in place, or to an allocated way, or down. The response form
to R depends only on the pass, as given in the following table.

===========================  =================================================
Case                         Responses from the slice to R
===========================  =================================================
DWT                          Comp after S's Comp. S sends DBIDResp to R
Order nonzero                DBIDRespOrd at the pass, then Comp when every
                             snoop is answered
No snoops sent               CompDBIDResp at the pass
Snoops sent                  DBIDResp at the pass, then Comp when every snoop
                             is answered
===========================  =================================================

The requester sends its data after DBIDResp, DBIDRespOrd or CompDBIDResp,
as NonCopyBackWrData, or as NCBWrDataCompAck when it has already received
Comp and set ExpCompAck, or as WriteDataCancel. When ExpCompAck is set and
data was sent without CompAck, R sends CompAck after it has received Comp.
An ordered write must set ExpCompAck. WriteDataCancel writes none of R's
bytes, but dirty snoop data already collected is still written. When such a
write allocated a way, that data may be written down and the way filled from
memory after it. The line is released at the last of: Comp sent, data
received, the merged write committed (SLC written, or S's DBIDResp received
and the data sent), S's Comp for a DWT write, and CompAck when expected.

The sequence without DWT, with snoops and with CompAck is given in the
following table. Step 4 may come before step 3.

====  ======  ========  ==================  ==================================
Step  From    To        Message             Key fields
====  ======  ========  ==================  ==================================
1     R       H         WriteUniquePtl      TxnID t, ExpCompAck 1
2     H       R         DBIDResp            TxnID t, DBID k
3     H       each C    SnpCleanInvalid     TxnID k
4     R       H         NonCopyBackWrData   TxnID k, BE within the window
5     C       H         SnpResp or          TxnID k
                        SnpRespData(Ptl)
6     H       R         Comp                TxnID t, DBID k
7     R       H         CompAck             TxnID k
8     H       S         WriteNoSnpFull or   Merged line, section 4.14
                        WriteNoSnpPtl
====  ======  ========  ==================  ==================================

Without snoops, steps 2 and 6 become one CompDBIDResp, and R may then send
NCBWrDataCompAck in place of steps 4 and 7. Without CompAck, step 7 is
absent. For an ordered write, step 2 is DBIDRespOrd.

The sequence with DWT is given in the following table.

====  ======  ========  ==================  ==================================
Step  From    To        Message             Key fields
====  ======  ========  ==================  ==================================
1     R       H         WriteNoSnpFull      TxnID t
2     H       S         WriteNoSnpFull      TxnID m, DoDWT 1, ReturnNID R,
                                            ReturnTxnID t
3     S       R         DBIDResp            TxnID t, DBID d
4     R       S         NonCopyBackWrData   TxnID d, or WriteDataCancel
5     S       H         Comp                TxnID m, Resp 1 if cancelled
6     H       R         Comp                TxnID t, DBID k
7     R       H         CompAck             TxnID k, when ExpCompAck
====  ======  ========  ==================  ==================================

4.6 Zero writes
---------------

WriteNoSnpZero and WriteUniqueZero follow section 4.5 without DWT. The line
is filled with zeros at requester priority, so zeros win over any snooped
dirty data, and R sends no data flit. The responses to R are the same as for
a non-DWT write (CompDBIDResp, or DBIDResp then Comp, or DBIDRespOrd then
Comp). The zero line goes to the dirty SLC copy, an allocated way, or S as
WriteNoSnpFull.

4.7 WriteUniqueFullStash
------------------------

WriteUniqueFullStash runs the WriteUniqueFull flow. After Comp has been sent,
and when StashNID is a valid cluster other than R, the slice sends
SnpStashUnique to StashNID and releases the line when its SnpResp arrives.

4.8 Copy-backs
--------------

Every copy-back is answered with CompDBIDResp at the pass. R then sends
CopyBackWrData with Resp set to its state at the time of sending and BE set
on the bytes it holds (all 64 for the Full forms). A copy-back needs no
CompAck, except WriteEvictOrEvict. The decision is given in the following
table.

======================  =====================================================
Case                    Action
======================  =====================================================
SF does not list R      The data must have Resp I and no byte enabled, and is
                        dropped. No allocation
Data Resp I             Nothing is written. An existing SLC copy keeps its
                        data. A way allocated at the pass is filled by a
                        memory read
Data clean (UC, SC)     Written only to a way allocated at the pass
Data dirty (UC_PD,      Written to the SLC copy (hit) or to an allocated way,
SD_PD)                  marked dirty. Otherwise written down
======================  =====================================================

A copy-back allocates on an SLC miss when its class is enabled (copy-back and
write-evict classes, both on by default) and the SF records no owner other
than R. A sharer's clean data can be newer than memory while the owner holds
the line SD, so it never becomes a clean SLC copy, which a later MakeInvalid
of the owner's data would leave behind. The owner condition applies to every
copy-back form, the combined forms of section 4.9 included. The final SF
entry removes R for WriteBackPtl, WriteBackFull and WriteEvictFull and is
unchanged for WriteCleanFull. When R was the recorded owner, its removal
also clears the owner field, as an Evict from the owner does. The line is
released when the data has been handled.

WriteEvictOrEvict is always answered as an eviction: the slice sends Comp
(Resp I), R sends CompAck and keeps no copy, and R is removed from the SF.
The slice never takes data for it.

The copy-back sequence is given in the following table.

====  ======  ========  ==================  ==================================
Step  From    To        Message             Key fields
====  ======  ========  ==================  ==================================
1     R       H         WriteBackFull       TxnID t
2     H       R         CompDBIDResp        TxnID t, DBID k
3     R       H         CopyBackWrData      TxnID k, Resp UC_PD, all BE
====  ======  ========  ==================  ==================================

4.9 Combined write and CMO
--------------------------

A combined request runs its write flow (section 4.5 or 4.8) and then the
maintenance part. The CleanSh and CleanInv parts of the immediate-write forms
need no extra action in the slice. CompCMO is sent after Comp (or after the
copy-back data has been handled) once the write is committed and the
maintenance part below has finished. These forms allocate only when the CMO
class is enabled (default off), and the copy-back forms only under the owner
condition of section 4.8.

The persist forms (CleanShPerSep) never allocate. At the pass the SLC copy is
invalidated and, if it was dirty, its data is read for merging. The merged
line is written down, using DWT under the rule of section 4.5. After S has
accepted it (DBIDResp, or S's Comp for DWT) the slice sends
CleanSharedPersistSep to S. R then receives CompCMO and Persist, or one
CompPersist, under the same rule as section 4.4. The sequence for
WriteNoSnpFullCleanShPerSep with DWT is given in the following table.

====  ======  ========  ======================  ==============================
Step  From    To        Message                 Key fields
====  ======  ========  ======================  ==============================
1     R       H         WriteNoSnpFull-         TxnID t
                        CleanShPerSep
2     H       S         WriteNoSnpFull          TxnID m, DoDWT 1, ReturnNID R,
                                                ReturnTxnID t
3     S       R         DBIDResp                TxnID t, DBID d
4     R       S         NonCopyBackWrData       TxnID d
5     S       H         Comp                    TxnID m
6     H       R         Comp                    TxnID t, DBID k
7     H       S         CleanSharedPersistSep   TxnID m2
8     S       H         CompCMO                 TxnID m2
9     H       R         CompCMO                 TxnID t
10    S       H         Persist                 TxnID m2
11    H       R         Persist                 TxnID t
====  ======  ========  ======================  ==============================

For the copy-back persist forms, steps 2 to 6 are replaced by CompDBIDResp,
CopyBackWrData, any snoops given below and the slice's own write down. When a
copy-back persist form has nothing dirty to write (data with Resp I or clean,
no dirty snoop data and no dirty SLC copy), nothing is written down and step
7 follows once the data has been handled and every snoop answered.

The other combined forms choose DWT under the same rule of section 4.5 as
their plain writes, WriteUniquePtl forms included. CompCMO then follows the
slice's Comp, which is sent after S's Comp.

The maintenance part of a copy-back form is chosen from the SF state found at
the pass. R has lost the line when the SF does not list R, or records an
owner other than R. This happens when a snoop overtakes the copy-back
(section 6.2), and another cluster may then hold the line dirty. When the SF
records R as owner, or lists R with no owner recorded, no other cluster can
hold the line dirty. The snoops are given in the following table, where
Others is taken from the SF state at the pass. WriteBackFullCleanInv also
removes the SF entry.

=============================  ===================  ==========================
Form                           R has lost the line  Otherwise
=============================  ===================  ==========================
WriteBackFullCleanSh,          SnpCleanShared to    none
WriteCleanFullCleanSh,         Others
WriteBackFullCleanShPerSep,
WriteCleanFullCleanShPerSep
WriteBackFullCleanInv          SnpCleanInvalid to   SnpCleanInvalid to Others
                               Others
=============================  ===================  ==========================

When R has lost the line, the CleanSh part is the CleanShared flow of section
4.4 (CleanSharedPersistSep for the CleanShPerSep forms) for the SF state at
the pass, and it is added to the copy-back flow. R still receives
CompDBIDResp at the pass. R cannot hold the line dirty in this state, so its
data carries Resp I (or a clean state when the SF still lists R) and causes
no write. Any bytes it enables are merged over the snoop data under the rule
of section 4.1. The copy-back part leaves the SF entry as section 4.8 gives
it.

Dirty snoop data is placed as follows:

* WriteBackFullCleanSh, WriteCleanFullCleanSh and WriteBackFullCleanInv write
  it to the SLC copy if the line hits, and otherwise write it down.
* The CleanShPerSep forms write it down, merged over a dirty SLC copy into
  one write (section 4.1).

CompCMO of a CleanSh or CleanInv copy-back form is sent only when the
copy-back data has been handled, every snoop is answered and any dirty data
is written (SLC written, or S's DBIDResp received and the data flit sent).
It may leave in the cycle of that data flit, never before it. The
CleanShPerSep forms send CleanSharedPersistSep to S under the same
conditions, and R then receives CompCMO and Persist, or one CompPersist,
under the rule of section 4.4. The sequence of WriteBackFullCleanShPerSep
after R has lost the line is given in the following table.

====  ======  ========  ======================  ==============================
Step  From    To        Message                 Key fields
====  ======  ========  ======================  ==============================
1     R       H         WriteBackFull-          TxnID t
                        CleanShPerSep
2     H       R         CompDBIDResp            TxnID t, DBID k
3     H       each C    SnpCleanShared          TxnID k, DoNotGoToSD 1
4     R       H         CopyBackWrData          TxnID k, Resp I, no byte
                                                enabled
5     C       H         SnpResp or              TxnID k
                        SnpRespData
6     H       S         WriteNoSnpFull or Ptl   If dirty data exists, with
                                                DBIDResp, data and Comp as in
                                                section 4.14
7     H       S         CleanSharedPersistSep   TxnID m, after steps 4 and 5,
                                                and after step 6 is accepted
8     S       H         CompCMO                 TxnID m
9     H       R         CompCMO                 TxnID t
10    S       H         Persist                 TxnID m
11    H       R         Persist                 TxnID t
====  ======  ========  ======================  ==============================

Steps 2 and 3 leave in either order, and step 4 may arrive at any time
after step 2. Steps 3 and 5 are absent when Others is empty. For
WriteBackFullCleanSh and WriteCleanFullCleanSh, steps 7, 8, 10 and 11 are
absent and CompCMO follows steps 4 and 5 and the write of any dirty data.

4.10 Atomics
------------

An atomic runs in the slice on a line made unique there. SnpCleanInvalid is
sent to every cluster listed in the SF, R included. The old line is built
from dirty snoop data, the SLC copy and, on a miss, a memory read through the
slice (never DMT). The result is written to the SLC copy, or to an allocated
way (atomic class, on by default), otherwise down. The final SF entry is
removed. The sequence is given in the following table.

====  ======  ========  ==================  ==================================
Step  From    To        Message             Key fields
====  ======  ========  ==================  ==================================
1     R       H         AtomicLoad          TxnID t, Size, Addr
2     H       R         DBIDResp            TxnID t, DBID k
3     R       H         NonCopyBackWrData   TxnID k, operand, BE on the
                                            outbound window only
4     H       each C    SnpCleanInvalid     TxnID k
5     H       R         CompData            TxnID t, old value, Resp I
====  ======  ========  ==================  ==================================

AtomicStore ends with Comp (Resp I) in place of CompData. Step 4 is free
against steps 2 and 3. CompData is sent once the operand has arrived, every
snoop is answered and the old line is complete, and it always carries the
value from before the atomic. Comp for AtomicStore is sent once the result is
committed (SLC written, or S's DBIDResp received and the data sent). Atomics
carry ExpCompAck 0, never send WriteDataCancel, and are released when the
result is committed and the last response is sent.

An AtomicCompare whose compare value differs writes nothing. An operation
whose old bytes in the window are poisoned writes nothing either, and its
CompData carries the poison. In both cases the old line is still committed
where a result would have gone, as a dirty SLC copy or way, or written down.

Operands are little-endian and placed at their byte offset in the line. For
AtomicStore, AtomicLoad and AtomicSwap the operand occupies bytes Addr[5:0]
to Addr[5:0]+Size-1. For AtomicCompare of outbound size N (2 to 32 bytes),
the window is the N bytes starting at Addr[5:0] rounded down to a multiple of
N. The compare value occupies the N/2 bytes at Addr[5:0], and the swap value
occupies the other half of the window. When the N/2 bytes at Addr equal the
compare value, the swap value is written into those N/2 bytes, and the other
half of the window is never written. In CompData the old
value occupies the inbound window (Size bytes at Addr, or N/2 bytes at Addr
for AtomicCompare) with its byte enables set. Bytes and byte enables outside
the inbound window carry no meaning. For example, a 16-byte AtomicCompare at
offset 0x28 has its window at 0x20 to 0x2F, compare data at 0x28 to 0x2F and
swap data at 0x20 to 0x27.

4.11 Exclusives
---------------

Snoopable exclusive loads (ReadClean, ReadNotSharedDirty, ReadShared,
ReadPreferUnique with Excl) run as ordinary reads and answer RespErr OK. A
snoopable exclusive store (CleanUnique or MakeReadUnique with Excl) passes
when the SF lists R at the pass. A passing store runs its normal flow and
answers EXOK. A passing MakeReadUnique takes its data through the slice
(never DCT or DMT), so that the CompData carrying EXOK comes from the slice.
A failing CleanUnique answers Comp with Resp I and OK, sends no snoops and
changes nothing, and still waits for CompAck. A failing MakeReadUnique runs
as a ReadShared and answers OK. Excl on any other request except ReadNoSnp,
WriteNoSnpFull and WriteNoSnpPtl is ignored.

The non-snoopable monitor has one entry for each of the 64 LPID values,
chosen by LPID alone whatever the SrcID. Each entry is either empty or holds
one line, and every entry is empty after reset. ReadNoSnp with Excl sets its
LPID's entry to the line, whatever the entry held before, and answers EXOK.
It never uses DMT or Sep. WriteNoSnpFull or WriteNoSnpPtl with Excl passes
when its LPID's entry holds the line at the pass, whichever bytes of the line
the load and the store cover. A passing store answers EXOK and runs as a
non-DWT write. A failing store answers OK, takes its data and drops it.

Each request acts on the monitor at its place in the order of its line
(section 6.1). It can change the entry of its own LPID and the entries of
other LPIDs that hold the same line, as given in the following table. No
other entry changes.

==============================================  ===========  ================
Event                                           Own entry    Other entries
==============================================  ===========  ================
ReadNoSnp with Excl                             Set          Kept
Passing WriteNoSnp with Excl                    Cleared      Cleared
Failing WriteNoSnp with Excl                    Kept         Kept
Other immediate write or zero write             Kept         Cleared
Atomic                                          Kept         Cleared
Copy-back data UC_PD or SD_PD, a byte enabled   Kept         Cleared
Other copy-back data                            Kept         Kept
Any other request                               Kept         Kept
==============================================  ===========  ================

A combined write-plus-CMO acts as its write. An immediate write clears
whatever its byte enables and poison bits, and it clears at its pass, so a
write whose data is later cancelled with WriteDataCancel has cleared the same
entries. An atomic clears even when it writes nothing (section 4.10), because
the slice still commits the old line.
Excl on a request other than ReadNoSnp, WriteNoSnpFull and WriteNoSnpPtl has
no effect on the monitor, so such a write keeps its own entry like any other.
CleanUnique and MakeReadUnique with Excl, passing or failing, MakeUnique and
MakeInvalid clear nothing. Neither do dirty snoop data, back-invalidation,
write-backs from the SLC and set/way maintenance, which only move a value
the line already had. A cluster's store to a cached copy therefore reaches
the monitor only as dirty copy-back data. Refused and malformed requests
(section 3.1) never act on the monitor, and a retried request acts only when
it is re-sent and accepted.

Poison and RespErr do not change these effects. A ReadNoSnp with Excl whose
CompData carries the subordinate's DERR or NDERR in place of EXOK (section
3.2) still sets its entry, and a passing store answered with such an error
still clears as a passing store.

The entries of several LPIDs can hold one line. Their exclusive stores are
serialized, so the first to pass clears the other entries and at most one
passes. Requests of one LPID to different lines are unordered, so when two
exclusives of one LPID to different lines are in flight together, the
monitor may take them in either order. After two such ReadNoSnp with Excl,
for example, the entry holds either line.

4.12 Back-invalidation
----------------------

When a request needs an SF way and its set has no free way, the slice evicts
an SF entry whose line has no transaction in flight. An internal flow sends
SnpCleanInvalid to every cluster listed for the victim line. When no internal
tracker is offered, the request waits, in order with other such requests,
for the next tracker that frees (section 7.2). Dirty data is written to the
victim line's SLC copy if it has one, otherwise down. The victim line is
held until every snoop is answered and the write is committed.
When a write-back of the same line from the SLC is still in flight, the
snoops are sent only after that write has been accepted by S.

4.13 Retry
----------

A request that finds no tracker for its class, or that the rule of section
7.2 holds back behind waiting retries, is answered with RetryAck. The slice
later sends PCrdGrant for that class, and R re-sends the oldest of its retried
requests of that class with AllowRetry 0. That request is always accepted.
The sequence is given in the following table.

====  ======  ========  ==============  ======================================
Step  From    To        Message         Key fields
====  ======  ========  ==============  ======================================
1     R       H         any request     TxnID t, AllowRetry 1, QoS q
2     H       R         RetryAck        TxnID t, DBID 0, PCrdType 0, QoS q
3     H       R         PCrdGrant       TxnID 0, DBID 0, PCrdType 0, QoS
                                        {class, 2'b00}
4     R       H         same request    AllowRetry 0, PCrdType 0, QoS class
                                        as granted
====  ======  ========  ==============  ======================================

4.14 Subordinate sequences
--------------------------

The slice sends these downstream requests only: ReadNoSnp, ReadNoSnpSep,
WriteNoSnpFull, WriteNoSnpPtl and CleanSharedPersistSep. Every downstream
request has Size 6 and Addr[5:0] = 0, and a partial write enables only its
valid bytes. Each uses its own downstream table entry (TxnID 0x80 plus
index), which is freed only after the last subordinate response and, for
DMT, the requester's CompAck. The subordinate's side is given in the
following table.

=========================  ===================================================
Request                    Subordinate sends
=========================  ===================================================
ReadNoSnp, ReturnNID H     CompData to H (TxnID m), then ReadReceipt to H
ReadNoSnp, DMT             CompData UC to R (TxnID ReturnTxnID, HomeNID H,
                           DBID m), then ReadReceipt to H
ReadNoSnpSep               DataSepResp to R (TxnID ReturnTxnID, HomeNID H),
                           then ReadReceipt to H
WriteNoSnp, DoDWT 0        DBIDResp then Comp, or Comp then DBIDResp, or one
                           CompDBIDResp, to H. The slice then sends
                           NonCopyBackWrData with TxnID = S's DBID
WriteNoSnp, DoDWT 1        DBIDResp to R (TxnID ReturnTxnID, DBID d), and Comp
                           to H after R's data or WriteDataCancel, with the
                           cancel reported in Resp
CleanSharedPersistSep      CompCMO and Persist in either order, or one
                           CompPersist, to H
=========================  ===================================================

Every subordinate response carries RespErr, and ReadReceipt carries the error
of the read it closes.

5. Obligations of Clusters and Subordinates
===========================================

The slice is correct only if its link partners keep the rules in the
following table. The testbench models keep them, and checkers flag a
break.

===========================================  =================================
Rule                                         Reason
===========================================  =================================
A cluster answers every snoop without        Snoops and copy-backs would
waiting for its own outstanding requests,    otherwise wait on each other
including a copy-back of the same line
A cluster with a copy-back in flight         The slice never updates tags
answers every snoop of that line with        from responses, and the SF
SnpResp I, or SnpRespData I_PD (or           must stay a superset.
SnpRespDataPtl I_PD) from its copy-back      SnpMakeInvalid needs no data,
data, and goes to I. SnpMakeInvalid is       because the requester writes
always answered with SnpResp I               the whole line
A stash target answers SnpStashUnique and    A stash flow writes no data, so
SnpStashShared with SnpResp and keeps its    dirty data in a stash answer
state, also with a copy-back in flight,      would be lost
and never returns data to them
A copy-back sent after the line was          The slice drops it
invalidated carries CopyBackWrData with
Resp I and no byte enabled
An owner that forwards (DCT) keeps the       The SF owner written at the
dirty state (SD or, for SnpOnceFwd, its own  pass stays exact
state) and sends SnpRespFwded, never
SnpRespDataFwded
A cluster holds only UC, UD, SC, SD or I,    Dirty lines always have an SF
may drop UC or SC silently, may change UC    owner
to UD silently, and never drops UD or SD
without a copy-back
A cluster that holds the line in UC, UD, SC  A fallback is only for lost lines
or SD forwards when it gets a forwarding
snoop
A requester of WriteUnique, an atomic, a     The slice does not snoop R
CleanInvalid or a MakeInvalid holds no
copy, and a requester of CleanShared or a
persist CMO holds no dirty copy
ReadNoSnp and every WriteNoSnp form,         WriteNoSnp sends no snoops and
WriteNoSnpZero included, go only to lines    leaves the SF unchanged, so a
that no cluster caches                       cached copy would keep its old
                                             bytes
A cluster sends its own cluster number in    The monitor entry is chosen by
LPID[5:1]                                    LPID alone (section 4.11)
Shared and unique reads, CleanUnique,        The slice waits for CompAck
MakeUnique, WriteEvictOrEvict and ordered
writes set ExpCompAck. Atomics do not
A MakeUnique requester writes every byte     MakeUnique carries no data
of the line before it gives the line up
A cluster that has sent a request with       Only then is the line serialized
Order set sends the next ordered write only
after DBIDRespOrd
A cluster re-sends a retried request only    The credit reserves its tracker,
with a PCrdGrant of its class, and re-sends  and the retry bounds of section
its oldest retried request of that class     7.3 assume the oldest goes first
for every PCrdGrant it receives
Write data BE is zero outside the window     Merged by byte
set by Addr and Size, all ones for Full
writes and for atomics inside the window,
and zero on WriteDataCancel and
CopyBackWrData with Resp I
A cluster or subordinate sends data only to  Data is steered by TxnID
a TxnID that the slice has named for it      alone. A flit that names no
                                             sink is dropped and logged
A subordinate orders requests to one         Slice writes release their line
address in the order it accepts them, and    at DBIDResp
it accepts a write when it sends DBIDResp
A subordinate sends ReadReceipt to the       Frees the downstream entry and
slice after the data of every read, with     logs DMT errors
the RespErr of that read
DMT CompData carries HomeNID = the slice,    The CompAck reaches the
DBID = the downstream TxnID and Resp UC      downstream table
Persist (or CompPersist) for                 Gives the Persist to R its
CleanSharedPersistSep means every write to   meaning
that line accepted earlier is persistent
===========================================  =================================

6. Ordering and Collisions
==========================

6.1 Serialization
-----------------

The slice serializes requests per line in the order of their pipeline
passes. A request that finds the line held waits in a queue behind it and
runs, in queue order, after the holder releases the line. Requests from one
cluster are taken in arrival order, except that a retried request is taken
when it is re-sent. The order between requests of different clusters to one
line is free. Requests to different lines are unordered, but every response
the slice sends to one cluster on one channel leaves in the order the slice
sends it.

6.2 Collision outcomes
----------------------

Every case where requests meet on one address or resource is listed in the
following table with its outcome. "First" means first to pass the pipeline.

===============================  =============================================
Case                             Outcome
===============================  =============================================
Two requesters on one line       Serialized. The second sees every effect of
                                 the first. Which goes first is free
Copy-back racing a snoop, snoop  The cluster answers SnpResp I or SnpRespData
first                            I_PD from its copy-back data. Its copy-back
                                 data later arrives with Resp I and is
                                 dropped. A CleanSh or CleanShPerSep form
                                 then runs its maintenance part as for a lost
                                 line (section 4.9)
Copy-back racing a snoop,        The copy-back is handled first. A copy-back
copy-back first                  that removes R from the SF (section 4.8)
                                 makes the other request send R no snoop.
                                 WriteCleanFull and the WriteCleanFull forms
                                 leave R listed, so R is snooped as any
                                 sharer
WriteUniquePtl while the owner   Either order gives the same line: R's bytes
has WriteBackFull in flight      over the owner's dirty data. Ptl first: the
                                 owner's SnpRespData I_PD is merged under R's
                                 bytes (no DWT, an owner is recorded) and the
                                 copy-back data (Resp I) is dropped. Copy-back
                                 first: its data lands in the SLC or memory
                                 and the Ptl write merges over it
Back-invalidation and a line     Never meet. A line with a transaction in
under DCT                        flight is never chosen as an SF victim. A
                                 read arriving after a victim was chosen waits
                                 for the back-invalidation and then misses in
                                 the SF
DWT write cancelled after        S reports the cancel in its Comp, R receives
DBIDResp                         a normal Comp, the line keeps its previous
                                 value and the cancel is logged
Exclusive store whose copy is    The invalidating request passes first and
invalidated in flight            removes R from the SF, so R's CleanUnique or
                                 MakeReadUnique with Excl fails (OK). Of two
                                 LPIDs racing exclusive stores to one line, at
                                 most one passes
Atomic to a line held SD         SnpCleanInvalid to the SD owner and every
elsewhere                        sharer. The owner's I_PD data forms the old
                                 value, whether it arrives before or after the
                                 operand. InitialData is that old value
Non-snoopable exclusive pair     An event that clears the entry (section
                                 4.11) between ReadNoSnp Excl and WriteNoSnp
                                 Excl makes the store fail
Retries racing grants            RetryAck precedes every PCrdGrant that it
                                 causes. A grant is for a class, not a
                                 request. A cluster never receives more grants
                                 of a class than it has outstanding retries
                                 of that class
New request while retries wait   Whether a new request is accepted or
                                 retried is free while any retry is
                                 ungranted (section 7.2). What holds is the
                                 row above, the grant of each class in
                                 RetryAck order, the oldest-aged rule of
                                 section 7.2 and the bounds of section 7.3
Set/way maintenance racing       The maintenance command is serialized with
traffic                          the requests to the line held in that way,
                                 like a request. Traffic before it sees the
                                 old state, traffic after it the new state.
                                 While the command waits for transactions on
                                 that line, a new request to the line waits
                                 at the head of the request receive buffer,
                                 and every request behind it waits too, for
                                 at most the bound of section 8. The bounds
                                 of sections 7.3 and 9.1 do not cover this
                                 wait
SLC victim and a line with a     Never meet. A line with a transaction in
transaction in flight            flight is never chosen as an SLC victim, so a
                                 write-back of an SLC victim follows the last
                                 response of every earlier transaction on the
                                 line
Write-back of an SLC victim or   The later request waits until S has accepted
of a set/way clean and a later   the write-back and its data has been sent
request to that line
SF victim line with an SLC       The back-invalidation waits until S has
write-back in flight             accepted the write-back, then snoops
Reset in mid-traffic             Every transaction is dropped. Partners are
                                 reset with the slice. After the sweep the SF,
                                 the SLC and the exclusive monitor are empty,
                                 so dirty SLC data is lost
===============================  =============================================

7. Retry and QoS
================

7.1 Tracker allocation
----------------------

Of the NUM_TRACKERS trackers, INTERNAL_TRACKERS are never given to requests
and serve back-invalidation flows. A set/way command takes no tracker. The
rest form the ingress pool. Each QoS class has a reservation that only that
class may use, and the remainder of the pool is shared by all classes, or
none when the reservations add up to the pool or more. A class fills its own
reservation first and takes shared trackers beyond it. A freed tracker of a
class goes back to the shared part while the class holds more than its
reservation, so the reserved part in use by a class is always the smaller of
its trackers in use and its reservation. A request of class c may therefore
take a tracker when all of the following hold:

* fewer trackers than the ingress pool are in use by requests,
* class c holds fewer trackers than its reservation, or the trackers that
  all classes hold beyond their reservations number fewer than the shared
  part.

The reservation of each class is the larger of its register value and its
hardware floor. In the full build the class-3 floor is one tracker for
each of the 32 clusters. The values are given in the following table.

==========================  =========  ===========  ==========================
Item                        Full       Reduced      Notes
==========================  =========  ===========  ==========================
NUM_TRACKERS                128        32
INTERNAL_TRACKERS           16         4
Ingress pool                112        28
Floor, class 0              8          2
Floor, class 1              8          2
Floor, class 2              8          2
Floor, class 3              32         8
Shared at the floors        56         14
Retry age limit (default)   400        400          Cycles in the class queue
==========================  =========  ===========  ==========================

7.2 Grant order
---------------

For each class the slice keeps a queue of its ungranted retries in the order
in which their RetryAcks were sent. The age of a retry counts from the cycle
of its own RetryAck, and a retry is aged once its age reaches the age limit.
A freed tracker serves internal flows first. While a request waits for an SF
victim tracker (section 4.12), every freed tracker, of a request or of an
internal flow, goes to that request's back-invalidation, and it counts as
busy for its class until that flow ends. Otherwise a freed tracker refills
the two trackers kept for internal flows when either is missing. Any other
freed tracker goes to the first of:

1. The oldest aged queue head whose class may use the tracker, whatever its
   class.
2. The head of the queue of the highest class that has a queued retry and
   may use the tracker. A class whose retries are all in overflow (below)
   has no head and is passed over.
3. A new request.

While any retry is ungranted, a new request is accepted only in one of two
cases. In the first, its class holds fewer trackers than its reservation and
has no ungranted retry of its own. Such a request takes a tracker that no
other class may take under section 7.1, so it passes their retries. It still
uses a free tracker and a place in the ingress pool, so while a class with
an ungranted retry may take a tracker, it is accepted only when, in the
cycle before, more than four trackers not offered to internal flows were
free and more than four trackers of the ingress pool were not in use by
requests. In the second case, more than four trackers were free for its
class in the cycle before. Both of the following must then exceed four:

* the trackers that its class may still take under section 7.1,
* the trackers free in the ingress pool that are not offered to internal
  flows.

The reservations alone do not show free trackers, because internal flows
may hold every free tracker while a class still has room. Grants leave at
most one per cycle, and the margin leaves a tracker for the grant that can
be sent in the cycle after an acceptance. Whenever four or fewer trackers
are free and a class with an ungranted retry may take one, every freed
tracker that internal flows do not take goes to a retry ahead of new
requests.
Trackers free beyond the margin are given to new requests rather than left
idle while grants wait for the response channel.

A granted tracker is held for the re-sent request. A grant names a class and
a cluster, not a request, and the cluster re-sends its oldest retried
request of the granted class. The retries of one class are therefore granted
in RetryAck order, across clusters as well as within one cluster, except
for retries that have passed through overflow (below). Those are granted in
the order in which they were moved to the queue.

The order is applied to the state of the cycle before the PCrdGrant is sent.
A PCrdGrant can therefore leave tx_rsp in the cycle after the RetryAck it
answers, and a retry that reaches the age limit in the cycle of a grant is first
treated as aged at the next grant. A new RETRY_AGE applies to every waiting
retry from the cycle after it is written. Ages are kept to 16 bits, so a
retry that waits 65,536 cycles or more counts as young again.

Each class queue holds its first three retries in registers, and the four
queues share 252 further places. A retry that finds its class queue full,
or that belongs to a class with retries in overflow, is not queued but
counted in the overflow count of its class and cluster. Every request that
must be retried is therefore retried, however many retries wait, and a
request at the head of the receive buffer never waits for room. Whenever
its class queue has room, an overflow retry is moved to the tail of the
queue, taking the classes in turn and the clusters of a class in turn. The
age of a moved retry counts from the cycle in which it is moved. A grant
names only a class and a cluster, so a retry in overflow keeps its place
within its cluster and loses only its order against other clusters. Under
the workloads of section 9.3 at most 176 retries wait in the full build and
236 in the reduced build (section 7.3), so the overflow is never used there.

7.3 Retry bounds
----------------

The bounds are computed for the full build under the workloads of section
9.3, with every reservation at its floor. Every cluster keeps at most 8
requests outstanding and at most one per line, so at most 256 requests
exist. Classes 0 to 2 can hold at most 80 trackers, so with c3 class-3
requests in trackers at most 176 - c3 retries wait. A flow that does not
wait behind another on its line holds its tracker at most H = 160 cycles (a
memory read or write at 120 cycles of subordinate latency, plus the
pipeline, the mesh and CompAck). A tracker given to a grant is held for the
re-send before its flow starts, and a tracker handed to a back-invalidation
when it frees (section 7.2) stays busy for its class for that flow as well.
H includes neither.

The PCrdGrant reaches the cluster within 4 cycles, and the cluster re-sends
at once (section 9.2). The re-send is accepted as soon as it reaches the
head of the receive buffer, which takes it at most 12 cycles (4 in the mesh
and 8 flits ahead of it) when nothing ahead of it stalls. A new request
ahead of it is neither accepted nor retried in a cycle in which a PCrdGrant
is loaded, and one that must be retried also waits for the response
register, which the slice shares round-robin with the trackers' responses.
The re-send can therefore also wait for the rest of a run of grants, up to
2 cycles for each grant. A run holds at most the retries that were waiting
when it began, because no RetryAck is sent during it, so G grants after the
re-send's own add at most 2G cycles. The re-send term is R = 16 + 2G
cycles.

The 12 cycles hold only while rx_req keeps up with the request mesh. rx_req
takes at most one flit per cycle, and the mesh passes the flits waiting for
it in the order they were sent (section 9.2). Once flits wait in the mesh, a
re-send therefore also waits for every request flit sent to the slice before
it. Each flit ahead takes one cycle, or two when it is retried and the
response register goes to a tracker's response first. With F flits ahead of
the re-send in the mesh and the receive buffer, the re-send term becomes
R = 8 + 2F + 2G cycles. Every cluster keeps at most 8 requests outstanding,
so F is at most 255, and R alone can then exceed 200 cycles. The bounds
below use R = 16 + 2G and so assume that rx_req keeps up.

Class 3. Every cluster has at most one class-3 request outstanding, so at
most 32 exist at the clusters, and the class-3 reservation holds 32
trackers. A new class-3 request normally finds its class below its
reservation with no class-3 retry waiting, and it is then accepted whatever
retries of other classes wait (section 7.2). It is retried in three cases:

* A class with an ungranted retry may take a tracker while four or fewer
  trackers not offered to internal flows are free, or while the
  reservations add up to more than the pool and four or fewer pool places
  are left. The next free that internal flows do not take goes to that
  class's grant and ends the window.
* No tracker is free, because internal flows hold them.
* Its class has reached its reservation, because a freed class-3 tracker
  went to a back-invalidation, or because the tracker of its cluster's
  previous class-3 request is still finishing after the cluster saw that
  request complete (a write waiting for the subordinate's DBIDResp, or a
  read waiting for its CompAck).

Such a retry is granted when a class-3 tracker frees, within H cycles when
no class-3 tracker is held for a re-send or a back-invalidation, and it is
accepted within H + R cycles, 176 cycles when its re-send meets no run of
grants. The 200-cycle target holds for it while rx_req keeps up and the
run it meets holds at most 12 grants.

Any class. Take any retry. It becomes aged 400 cycles after its RetryAck.
Once it is aged, only older aged retries are granted ahead of it out of the
trackers it could use. A younger retry of another class goes ahead only
while the retry's own class cannot take a tracker, and then takes one from
its own reservation. At most 175 other retries wait, so at most 175 grants
are made ahead of it. A class-0 retry may use the 56 shared trackers and its
own 8. Under the convoy at most 33 trackers wait behind the hot line, so at
least 64 - 33 = 31 of them free in every window of H + 16 = 176 cycles, the
extra 16 being the hold of a granted tracker before its re-send arrives. The
175 grants ahead take at most ceil(175 / 31) = 6 windows, 1,056 cycles, and
the wait is at most 400 + 1,056 + R cycles. With G at most 175 that is
1,647 cycles when the grants leave in consecutive cycles and 1,822 cycles
when every grant waits a cycle for a tracker's response. The same figures
hold for classes 1 and 2. These worst cases exceed the 1,500-cycle target,
so the target cannot be shown from these rules alone. They need every
cluster to hold 8 requests, no class-3 request in a tracker and every
tracker outside the convoy granted in every window. With the class-3
reservation full (c3 = 32), 143 grants ahead take 5 windows and the wait is
at most 1,439 or 1,582 cycles. Taking aged retries oldest first is what
bounds the grants ahead. If the highest aged class went first instead, a
class-0 retry could wait behind every class-1 retry that aged after it.

New requests. A new request takes a tracker past a waiting retry of another
class only from its own reservation, or while more than four trackers are
free for its class. The first takes no tracker that the retry's class may
take under section 7.1, and it keeps the same margin of free trackers while
that class may take one. While the margin holds, a due grant always finds a
tracker and waits only for the response register, in which a PCrdGrant goes
ahead of a RetryAck or an error response. While four or fewer are free and
a waiting class may take one, every freed tracker that internal flows do not
take goes to a retry ahead of new requests. One case escapes the margin. A
request that passes by its reservation in a cycle in which no waiting class
may take a tracker can take the fresh tracker while a free in the same
cycle gives a waiting class room and refills an internal slot. That class's
grant then waits for the next free that internal flows do not take.

Where the bounds cannot be shown. The figures above assume that no flit
waits in the mesh for rx_req and that flows do not wait behind their line.
While rx_req is the bottleneck, a re-send waits R = 8 + 2F + 2G cycles, and
neither target can be shown for a retry whose re-send meets many flits. This
happens when a retry mix of section 9.3 starts from idle, because every
cluster sends its first 8 requests together and many of them are retried,
and later in a run whenever new requests queue in the mesh ahead of a
re-send. It applies to a class-3 request retried in one of the three cases
above. Nor can either bound be shown while SF misses keep every internal
tracker busy, because a freed tracker of any class then goes to a waiting
back-invalidation (section 7.2) and the frees counted above arrive later.
With reservations programmed above their floors, the shared part and the
frees in each window shrink and the figures grow. Outside the workloads of
section 9.3, a cluster that keeps more than one class-3 request outstanding
can exceed the class-3 reservation, and its retries are bounded only as in
the paragraph above on any class. The testbench measures the bounds on
every workload, and a miss is reported against the unchanged target.

8. Registers
============

The register map, with addresses, fields and reset values, is given in the
register specification (``doc/registers.rst``). The rules that tie the
registers to the behaviour in this document are given in the following
table.

=============================  ===============================================
Register function              Rule
=============================  ===============================================
Allocation table               One enable per class, read at the pass. A
                               request allocates an SLC way only on a miss and
                               only when its class is enabled
DCT, DMT and DWT enables       Each clear bit removes that option. Flows then
                               use the non-forwarding snoop, a memory read
                               through the slice, or a write through the
                               slice. All are set after reset
Partition masks                Four 16-bit way masks, selected by PGroup. An
                               allocating request chooses only among the ways
                               of its mask. A request whose mask is zero, or
                               whose masked ways all hold lines with a
                               transaction in flight, does not allocate. Hits
                               are not restricted
QoS reservations               One count per class, raised to the floor of
                               section 7.1
Retry age limit                Cycles after RetryAck at which a retry becomes
                               aged
Persistent-memory windows and  Select the subordinate node of each line
DDR interleave
Set/way maintenance            Clean, invalidate or clean-and-invalidate one
                               SLC set and way. Commands wait for the tag
                               sweep. A clean of a dirty way writes the line
                               down as one write-back (section 2.9). BUSY is
                               set when the command is written. It clears,
                               and IRQ_STATUS.MAINT is set, at the pass that
                               changes the way without a write-back or finds
                               nothing to change. After a write-back both
                               happen once S's Comp for it has reached
                               rx_rsp and its data has left on tx_dat,
                               within 8 cycles of the later of the two. For
                               C clusters with a request open to the line,
                               BUSY clears within 200 (C + 4) + 320 cycles
                               of the write, with subordinates within the
                               latencies of section 9.2
Error log and counts           The first error since the log was cleared is
                               held with its type, line address and SrcID.
                               Corrected and uncorrected events are counted
Interrupt status and enable    Status bits are write-one-to-clear. ``o_irq``
                               is high while any status bit and its enable
                               are both set
=============================  ===============================================

The allocation classes and their defaults are given in the following table.
Persistent forms, dataless requests and CMOs never allocate.

=====  =============  ===========================================  ========
Bit    Class          Requests                                     Default
=====  =============  ===========================================  ========
0      READ           ReadClean, ReadNotSharedDirty, ReadShared,   0
                      ReadUnique, ReadPreferUnique and
                      MakeReadUnique
1      READ_ONCE      ReadNoSnp and once reads                     0
2      WRITE          WriteNoSnp and WriteUnique, Ptl, Full and    0
                      Zero
3      COPY_BACK      WriteBackPtl, WriteBackFull, WriteCleanFull  1
4      WRITE_EVICT    WriteEvictFull                               1
5      ATOMIC         All atomics                                  1
6      STASH          WriteUniqueFullStash                         0
7      CMO            Combined write with CleanSh or CleanInv      0
=====  =============  ===========================================  ========

9. Performance
==============

9.1 Targets
-----------

The targets are given in the following table. They hold in the full build
with a subordinate latency of 60 to 120 cycles and 32 requesters, and they
are not changed to fit results. The reduced build is made for layout. Its
pipeline is the same, so the two latency targets hold there too, but its
28-tracker pool cannot carry the retry bounds of section 7.3 or the
throughput target, which are neither stated nor measured for it.

===============================================  =============================
Measure                                          Target
===============================================  =============================
Uncontended SLC read hit, from the request       At most 14 cycles
flit valid on rx_req to the CompData flit valid
on tx_dat
SF hit with no hazard (no transaction in flight  At most 8 cycles
on the line, and no earlier pass to its SF or
SLC set still in the pipeline or its tag write
buffers), from the request flit valid on rx_req
to the forwarding snoop valid on tx_snp, alone
and during a 32-target broadcast
SLC read hit that is not retried and does not    At most 160 cycles (H of
wait behind another transaction on its line,     section 7.3)
under any load, from request flit to CompData
50/50 read/write mix on the SLC-resident         At least 0.85 lines per cycle
workload
Longest wait from the first RetryAck of a        At most 1,500 cycles
request to its acceptance, any class
The same for class 3                             At most 200 cycles
===============================================  =============================

The 14-cycle hit target applies to an uncontended slice. Under any load, an
SLC read hit that was not retried and did not wait behind another
transaction on its line completes within H = 160 cycles of its request flit
(section 7.3). A retried hit is measured against the retry bounds of section
7.3 instead.

9.2 Measurement conditions
--------------------------

Every subordinate model draws one latency per request, uniform over 60 to
120 cycles. For a read it runs from the request to the data, and ReadReceipt
follows the data within 4 cycles. A write gets DBIDResp 2 to 6 cycles after
the request, and its latency runs from the data to Comp. Mesh links deliver
each flit 2 to 4 cycles after it is sent and return credits without extra
stalls in measurement runs. Flits waiting for rx_req are passed to it in the
order they were sent. A cluster re-sends its oldest retried request of a
class as soon as a PCrdGrant of that class reaches it. Every cluster keeps
at most 8 requests outstanding and at most one per line. Seeds are chosen by the testbench and
printed with each result.

Throughput counts each line once: CompData flits sent by the slice on
tx_dat plus write data flits received on rx_dat, over a window of 20,000
cycles that starts after warm-up, divided by the window length.

9.3 Workloads
-------------

Addresses are given as line addresses owned by the slice under test. The
workloads are defined in the following table.

==================  ==========================================================
Workload            Definition
==================  ==========================================================
SLC-resident hot    16,384 consecutive lines from 0x10000000 (1 MiB, exactly
set                 8 lines per SLC set). Warm-up: each line is read with
                    ReadUnique and written back with WriteBackFull, so it is
                    dirty in the SLC and cached nowhere. Mix: 50% ReadOnce
                    (Size 64, ExpCompAck 0) and 50% WriteUniqueFull (Order 0,
                    ExpCompAck 0), addresses uniform over the set, QoS class
                    0. The throughput target is met here
Memory-bound        The same mix with addresses uniform over 2^24 lines from
                    0x0. Reported next to the Little's-law bound of 64
                    downstream entries over a 90-cycle mean latency (about
                    0.71 lines per cycle). Not a target
Wide set (retry)    Addresses uniform over 2^24 lines from 0x0. Mix: 30%
                    ReadShared, 15% ReadUnique, 10% ReadOnce, 15%
                    WriteUniqueFull, 10% WriteUniquePtl, 10% WriteBackFull of
                    held lines, 5% CleanShared, 5% atomics
Hot set (retry)     The wide-set mix over the 16,384 hot lines
Single-line convoy  Every cluster keeps one request outstanding to line
                    0x20000000 (50% ReadUnique, 25% ReadShared, 25%
                    WriteUniquePtl) and fills its other 7 slots from the wide
                    set
QoS in retry runs   Classes 0, 1, 2 and 3 drawn with weights 40, 30, 20 and
                    10%, with at most one class-3 request per cluster
==================  ==========================================================

The latency targets are measured on an idle slice with credits available:
ReadShared to a line valid in the SLC and absent from the SF (first target),
and ReadShared to a line whose SF owner is another cluster (second target),
the latter also while a back-invalidation broadcasts to 32 clusters. Each
run prints the longest retry wait per class, the throughput, the memory-bound
figure and the mean tracker occupancy.

10. Departures from the Reference Documents
===========================================

The sequences above depart from the reference documents where those are
loose or describe options that the slice does not offer. Every departure is
given in the following table.

======================================  ======================================
Reference, section                      This specification
======================================  ======================================
CHI write transaction flows, Immediate  The subordinate sends DBIDResp to the
Write, section 2, scenario 1 (DWT)      requester, the requester sends its
                                        data to the subordinate, and the
                                        subordinate sends Comp to the slice
                                        (as in Part 3, section 8.5)
CHI write transaction flows, Immediate  A write gets DBIDResp or DBIDRespOrd,
Write, section 2, scenarios 2a and 3a;  never both, then Comp
Write Zero, section 2, scenario 1
CHI write transaction flows, Immediate  Write data (NonCopyBackWrData,
Write, section 2, scenarios 2b and 3b   NCBWrDataCompAck or WriteDataCancel)
                                        is always sent by the requester, never
                                        by the slice to the requester
CHI write transaction flows, Immediate  The subordinate sends DBIDResp then
Write, section 2, scenario 3c           Comp, or one CompDBIDResp, and the
                                        slice sends the data
CHI write transaction flows, Write      WriteUniqueZero invalidates copies
Zero, section 3                         with SnpCleanInvalid, and a zero write
                                        goes to the subordinate as
                                        WriteNoSnpFull of zeros
CHI write transaction flows, CopyBack   The slice never takes data for
Write, section 2, scenario 2            WriteEvictOrEvict. It answers Comp and
                                        the requester, which must hold the
                                        line clean, sends CompAck
CHI write transaction flows, CopyBack   WriteBackPtl and WriteBackFull leave
Write, section 3                        the requester in I, and WriteCleanFull
                                        leaves it holding a clean copy
CHI write transaction flows, Combined   The slice sends the subordinate a
Immediate Write + CMO, section 2,       plain WriteNoSnp (with DoDWT when
scenarios 1 and 2; Combined Immediate   allowed) and, for persist forms only,
Write + Persist CMO, section 2,         a separate CleanSharedPersistSep after
scenarios 1 and 2                       the write is accepted. CompCMO always
                                        follows Comp
CHI write transaction flows, Combined   The subordinate never sends write data
Immediate Write + CMO, section 2,       or WriteDataCancel to the requester
scenario 3b
CHI write transaction flows, Combined   The subordinate answers
Immediate Write + Persist CMO, section  CleanSharedPersistSep with CompCMO and
2, scenario 2a; Combined CopyBack       Persist or one CompPersist, never
Write + CMO, section 2, scenario 2c     Comp
CHI write transaction flows, Combined   Copy-back data always goes to the
CopyBack Write + CMO, section 2,        slice as CopyBackWrData, and the slice
scenario 2b                             writes it down itself
Part 3: CHI transaction types and       DMT data is CompData from the
flows, section 7.3                      subordinate, with DBID = the
                                        downstream TxnID for CompAck.
                                        DataSepResp is used only after
                                        ReadNoSnpSep
Part 3: CHI transaction types and       RespSepData is used only for reads
flows, section 7.5                      without CompAck, and the slice
                                        releases them at ReadReceipt
Part 3: CHI transaction types and       WriteNoSnpDef, WriteUniquePtlStash,
flows, sections 8.1, 8.2 and 9.3        CleanInvalidPoPA and
                                        CleanInvalidStorage are not supported
                                        and are malformed
Part 3: CHI transaction types and       The hints of ReadOnceCleanInvalid and
flows, section 7.1                      ReadOnceMakeInvalid are not acted on
Part 3: CHI transaction types and       ReadPreferUnique always grants a
flows, section 7.2                      unique state
Part 3: CHI transaction types and       The system monitor also clears other
flows, section 9.4                      LPIDs' entries for an atomic or
                                        immediate write that leaves the line
                                        unchanged or whose data is cancelled,
                                        and sees a cluster's store
                                        to a cached copy only when its dirty
                                        data is copied back (section 4.11)
======================================  ======================================
