=========================
Tenorite-HN Register Map
=========================

1. Register Block
=================

The registers of a slice are reached through an APB4 slave on the slice clock
and reset. Every register is 32 bits wide and sits at a word-aligned 12-bit
byte offset. Once the slice has left reset, transfers complete with zero wait
states. ``o_pready`` is high in every access phase from the cycle at which
interface section 1.1 accepts APB4 accesses, and low before that cycle and
while ``i_rst_n`` is asserted, so an earlier access phase waits. Byte strobes are honoured on every write, so bytes whose ``i_pstrb``
bit is clear keep their value, and a W1C bit is cleared only when its byte is
strobed. ``i_pprot`` is accepted and not checked.

A transfer ends with ``o_pslverr`` set, and has no effect, when the address is
not listed in section 2 (a misaligned address included) or when it writes a
register whose every field is RO. A failed read returns zero. Reserved bits
read as zero and ignore writes.

All registers are reset by ``i_rst_n``. The configuration fields drive the
slice directly, so a new value takes effect on the cycle after the write.
Every signal that the register block takes from the rest of the slice (error
reports, counted events, the maintenance handshake and the end of tag
initialization) is registered on entry, so each acts one cycle after its unit
reports it. The cycle counts in sections 5 to 8 start from that registered
report.

2. Register Map
===============

The registers are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 10 20 12 58

   * - Offset
     - Register
     - Reset
     - Description
   * - 0x000
     - ID
     - 0x5448000s
     - Identification and slice number (``s`` is SLICE_ID)
   * - 0x004
     - BUILD
     - build
     - Tracker count and SLC set count of the build
   * - 0x010
     - CTRL
     - 0x00000007
     - DCT, DMT and DWT enables
   * - 0x014
     - ALLOC
     - 0x00000038
     - SLC allocation enable per request class
   * - 0x020 + 4g
     - PART_MASK0..3
     - 0x0000FFFF
     - SLC way mask of partition group ``g``
   * - 0x030
     - QOS_RESERVE
     - 0x04020202
     - Trackers reserved per QoS class
   * - 0x034
     - RETRY_AGE
     - 0x00000190
     - Retry age limit in cycles
   * - 0x038
     - DDR_INTERLEAVE
     - 0x00000000
     - DDR channel selection
   * - 0x040
     - PMEM0_BASE_LO
     - 0xC0000000
     - Persistent region 0 base, line address bits [31:0]
   * - 0x044
     - PMEM0_BASE_HI
     - 0x00000003
     - Persistent region 0 base, line address bits [41:32]
   * - 0x048
     - PMEM0_LIMIT_LO
     - 0xDFFFFFFF
     - Persistent region 0 last line, line address bits [31:0]
   * - 0x04C
     - PMEM0_LIMIT_HI
     - 0x00000003
     - Persistent region 0 last line, line address bits [41:32]
   * - 0x050
     - PMEM1_BASE_LO
     - 0xE0000000
     - Persistent region 1 base, line address bits [31:0]
   * - 0x054
     - PMEM1_BASE_HI
     - 0x00000003
     - Persistent region 1 base, line address bits [41:32]
   * - 0x058
     - PMEM1_LIMIT_LO
     - 0xFFFFFFFF
     - Persistent region 1 last line, line address bits [31:0]
   * - 0x05C
     - PMEM1_LIMIT_HI
     - 0x000003FF
     - Persistent region 1 last line, line address bits [41:32]
   * - 0x060
     - MAINT
     - 0x00000000
     - Set/way maintenance command and status
   * - 0x080
     - ERR_STATUS
     - 0x00000000
     - First logged error
   * - 0x084
     - ERR_ADDR_LO
     - 0x00000000
     - Line address of the first error, bits [31:0]
   * - 0x088
     - ERR_ADDR_HI
     - 0x00000000
     - Line address of the first error, bits [41:32]
   * - 0x08C
     - ERR_SRC_NODE
     - 0x00000000
     - Node ID carried by the first error
   * - 0x090
     - CE_COUNT
     - 0x00000000
     - Corrected error count
   * - 0x094
     - UE_COUNT
     - 0x00000000
     - Uncorrectable error count
   * - 0x0A0
     - IRQ_ENABLE
     - 0x00000000
     - Interrupt enables
   * - 0x0A4
     - IRQ_STATUS
     - 0x00000000
     - Interrupt status
   * - 0x100 + 4n
     - PERF0..7
     - 0x00000000
     - Event counter ``n``

3. Register Fields
==================

The fields of every register are given in the following table. Access codes
are RO (read only), RW (read and write), W1C (write 1 to clear) and WO (write
only, reads as zero).

.. list-table::
   :header-rows: 1
   :widths: 16 16 9 7 12 40

   * - Register
     - Field
     - Bits
     - Access
     - Reset
     - Description
   * - ID
     - SLICE
     - [3:0]
     - RO
     - SLICE_ID
     - Slice number
   * - ID
     - DEVICE
     - [31:16]
     - RO
     - 0x5448
     - Fixed identification value
   * - BUILD
     - TRACKERS
     - [7:0]
     - RO
     - 128 or 32
     - Trackers in the build
   * - BUILD
     - SLC_SETS
     - [19:8]
     - RO
     - 2048 or 256
     - SLC sets in the build
   * - CTRL
     - DCT_EN
     - [0]
     - RW
     - 1
     - Forwarding snoops allowed
   * - CTRL
     - DMT_EN
     - [1]
     - RW
     - 1
     - Direct memory transfer allowed
   * - CTRL
     - DWT_EN
     - [2]
     - RW
     - 1
     - Direct write transfer allowed
   * - ALLOC
     - READ
     - [0]
     - RW
     - 0
     - Requests of class READ allocate
   * - ALLOC
     - READ_ONCE
     - [1]
     - RW
     - 0
     - Requests of class READ_ONCE allocate
   * - ALLOC
     - WRITE
     - [2]
     - RW
     - 0
     - Requests of class WRITE allocate
   * - ALLOC
     - COPY_BACK
     - [3]
     - RW
     - 1
     - Requests of class COPY_BACK allocate
   * - ALLOC
     - WRITE_EVICT
     - [4]
     - RW
     - 1
     - Requests of class WRITE_EVICT allocate
   * - ALLOC
     - ATOMIC
     - [5]
     - RW
     - 1
     - Requests of class ATOMIC allocate
   * - ALLOC
     - STASH
     - [6]
     - RW
     - 0
     - Requests of class STASH allocate
   * - ALLOC
     - CMO
     - [7]
     - RW
     - 0
     - Requests of class CMO allocate
   * - PART_MASKg
     - WAYS
     - [15:0]
     - RW
     - 0xFFFF
     - SLC ways that partition group ``g`` may allocate
   * - QOS_RESERVE
     - CLASS0..3
     - [8c+7:8c]
     - RW
     - 2, 2, 2, 4
     - Trackers reserved for QoS class ``c``, raised to the hardware floor
       by the ingress unit
   * - RETRY_AGE
     - LIMIT
     - [11:0]
     - RW
     - 400
     - Age in cycles past which a retry is served first
   * - DDR_INTERLEAVE
     - SHIFT
     - [1:0]
     - RW
     - 0
     - DDR channel selection, see section 4
   * - PMEMr_BASE_LO, PMEMr_LIMIT_LO
     - ADDR_LO
     - [31:0]
     - RW
     - see section 2
     - Line address bits [31:0]
   * - PMEMr_BASE_HI, PMEMr_LIMIT_HI
     - ADDR_HI
     - [9:0]
     - RW
     - see section 2
     - Line address bits [41:32]
   * - MAINT
     - OP
     - [1:0]
     - RW
     - 0
     - 0 clean, 1 invalidate, 2 clean and invalidate
   * - MAINT
     - GO
     - [4]
     - WO
     - 0
     - Start the command in OP, SET and WAY
   * - MAINT
     - BUSY
     - [5]
     - RO
     - 0
     - Command accepted and not yet finished
   * - MAINT
     - ERROR
     - [6]
     - W1C
     - 0
     - A GO was refused
   * - MAINT
     - SET
     - [18:8]
     - RW
     - 0
     - SLC set
   * - MAINT
     - WAY
     - [23:20]
     - RW
     - 0
     - SLC way
   * - ERR_STATUS
     - VALID
     - [0]
     - W1C
     - 0
     - An error is held. Clearing it clears OVERFLOW too
   * - ERR_STATUS
     - OVERFLOW
     - [1]
     - RO
     - 0
     - Another error arrived and was not held
   * - ERR_STATUS
     - CODE
     - [7:4]
     - RO
     - 0
     - Error code, see section 6
   * - ERR_STATUS
     - SOURCE
     - [10:8]
     - RO
     - 0
     - Reporting unit, see section 6
   * - ERR_ADDR_LO
     - ADDR_LO
     - [31:0]
     - RO
     - 0
     - Line address bits [31:0]
   * - ERR_ADDR_HI
     - ADDR_HI
     - [9:0]
     - RO
     - 0
     - Line address bits [41:32]
   * - ERR_SRC_NODE
     - NODE
     - [6:0]
     - RO
     - 0
     - Node ID reported with the error
   * - CE_COUNT, UE_COUNT
     - COUNT
     - [15:0]
     - RW
     - 0
     - Saturating event count
   * - IRQ_ENABLE, IRQ_STATUS
     - CE
     - [0]
     - RW, W1C
     - 0
     - Corrected error
   * - IRQ_ENABLE, IRQ_STATUS
     - UE
     - [1]
     - RW, W1C
     - 0
     - Uncorrectable error
   * - IRQ_ENABLE, IRQ_STATUS
     - OTHER
     - [2]
     - RW, W1C
     - 0
     - Any other logged error
   * - IRQ_ENABLE, IRQ_STATUS
     - MAINT
     - [3]
     - RW, W1C
     - 0
     - Maintenance command finished
   * - PERFn
     - COUNT
     - [31:0]
     - RW
     - 0
     - Free-running count of event ``n``

4. Memory Targets
=================

A line that is not in a persistent region goes to DDR subordinate node
48 + channel, where the channel is bits [2:0] of (line address >> 2 x
DDR_INTERLEAVE.SHIFT). Region ``r`` covers the line addresses
``a`` with base <= ``a`` <= limit, so the limit names the last line of the
region and any region can end at the last line of the address space. A line
in region ``r`` goes to node 56 + ``r``. Region 0 is checked before region 1,
and a region whose limit is below its base is empty.

The node of a downstream request is decoded when the slice builds that
request, so a change of DDR_INTERLEAVE or of a window applies to every
downstream request built after the write. This includes the write-back of a
line that was cached before the change, which goes to the line's new node.
A request built before the change keeps its old node.

The reset values place region 0 at PA 0xF0_0000_0000 up to and including the
line at PA 0xF7_FFFF_FFC0, and region 1 from PA 0xF8_0000_0000 up to and
including the last line, at PA 0xFFFF_FFFF_FFC0.

5. Set/Way Maintenance
======================

Software writes OP, SET and WAY together with GO. The command is accepted only
if BUSY reads 0, OP is not 3 and SET is below the SLC set count. BUSY is set by
the write and stays set until the slice reports the flow finished, which also
sets IRQ_STATUS.MAINT. A refused GO sets ERROR and starts nothing. While BUSY
is set, writes to MAINT change no field (a W1C of ERROR still works), so the
command under way always reads back.

A command written while the tag arrays are being initialized after reset waits
behind BUSY. It is presented to the pipeline once initialization has finished
and is taken exactly once.

The flow is finished at the pipeline pass that changes the way or finds
nothing to change, unless that pass cleans a dirty line. A pass that finds
the line in the way held by a transaction in flight changes nothing and is
repeated after that transaction. From then on, new requests to that line are
not started until the pass that changes the way, so BUSY clears within the
bound given in section 8 of the interface specification even under unbroken
traffic. A dirty line that is cleaned is written down with QoS 0xF, and the
flow is finished once the subordinate's Comp for that write has reached the
slice and its data has been sent. BUSY clear therefore means that the line
has left the slice. Every later request to the line waits until the
subordinate has accepted the write.

6. Error Log
============

The errors of the slice are reported by the units in the following table.
Each unit reports at most one error of each kind per cycle, and nothing
queues on the way to the log, so no report is lost. The SLC can report a tag
error and a data error in one cycle, the downstream memory interface a
write-back pool error, a subordinate response error and a subordinate data
error, the trackers a pass error and a WriteDataCancel, and the line buffers
one parity error on each of their two read ports.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - SOURCE
     - Unit
   * - 0
     - Request ingress
   * - 1
     - Snoop filter
   * - 2
     - SLC
   * - 3
     - Downstream memory interface
   * - 4
     - Trackers
   * - 5
     - Response and data routing
   * - 6
     - Line buffers

When no error is held, the first error is captured into ERR_STATUS,
ERR_ADDR_LO, ERR_ADDR_HI and ERR_SRC_NODE. When several reports arrive in the
same cycle, the one with the lowest SOURCE is captured and OVERFLOW is set.
Within one SOURCE a tag error comes before a data error, a pool error
before a response error before a data error, a pass error before a
WriteDataCancel, and read port A before read port B. An error that arrives while one
is held leaves the record as it is and sets OVERFLOW. A W1C of VALID in the
same cycle as a new error clears the old record and captures the new error.

Every reported error is counted, whatever the record holds. The codes and
their classes are given in the following table. CE_COUNT and UE_COUNT add all
events of their class in a cycle and stop at 0xFFFF. A write to a counter
replaces its value, and events in the cycle of that write are not counted.

.. list-table::
   :header-rows: 1
   :widths: 8 22 14 14 42

   * - CODE
     - Name
     - Class
     - Counted in
     - Raised by (SOURCE)
   * - 0x1
     - ERR_SF_TAG_CE
     - corrected
     - CE_COUNT
     - Single-bit SF tag error (1)
   * - 0x2
     - ERR_SF_TAG_UE
     - uncorrectable
     - UE_COUNT
     - Double-bit SF tag error (1)
   * - 0x3
     - ERR_SLC_TAG_CE
     - corrected
     - CE_COUNT
     - Single-bit SLC tag error (2)
   * - 0x4
     - ERR_SLC_TAG_UE
     - uncorrectable
     - UE_COUNT
     - Double-bit SLC tag error (2)
   * - 0x5
     - ERR_TAG_HARD
     - uncorrectable
     - UE_COUNT
     - Tag syndrome repeated on the replay after a scrub (4)
   * - 0x6
     - ERR_SLC_DATA_CE
     - corrected
     - CE_COUNT
     - Single-bit error in an SLC data word (2) or a write-back pool word (3)
   * - 0x7
     - ERR_SLC_DATA_UE
     - uncorrectable
     - UE_COUNT
     - Double-bit error in an SLC data word (2), parity error in a line
       buffer (6)
   * - 0x8
     - ERR_WB_DATA_UE
     - uncorrectable
     - UE_COUNT
     - Double-bit error in a write-back pool word (3)
   * - 0x9
     - ERR_SUB_RESP
     - other
     - none
     - RespErr DERR or NDERR in a subordinate's Comp, CompData, ReadReceipt,
       CompCMO, Persist or CompPersist (3)
   * - 0xA
     - ERR_WRITE_CANCEL
     - other
     - none
     - WriteDataCancel received by the slice (4)
   * - 0xB
     - ERR_DWT_CANCEL
     - other
     - none
     - Cancel reported in a subordinate's Comp of a DWT write (3)
   * - 0xC
     - ERR_MALFORMED
     - other
     - none
     - Malformed request (0)
   * - 0xD
     - ERR_BAD_SOURCE
     - other
     - none
     - Request from a node that is not a cluster (0)
   * - 0xE
     - ERR_UNEXPECTED
     - other
     - none
     - Inbound response or data flit that names no sink (5)
   * - 0xF
     - ERR_DATA_TIMEOUT
     - other
     - none
     - Write data owed to the error responder not sent (0)

ERR_ADDR holds the line address of the transaction that met the error. A tag
error holds the line of the pass that found it, whose low bits name the set,
because the damaged tag cannot be trusted, and ERR_UNEXPECTED holds zero.
ERR_SRC_NODE holds the requester's node for ingress and tracker errors, the
sending node for ERR_UNEXPECTED, the subordinate's node for subordinate
responses and DWT cancels, the slice's own node for write-back pool errors,
and zero for tag, SLC data and line buffer errors.

A pass that meets a single-bit tag error reports it as corrected, and so
does its replay if the syndrome repeats, because the replay also decides on
corrected words. The tracker then adds ERR_TAG_HARD, so a stuck tag bit met
by one request counts twice in CE_COUNT and once in UE_COUNT.

A subordinate read whose data came to the slice with an error is logged at
the data, and its ReadReceipt is not logged again. A ReadReceipt error that
reaches the slice before the data of its read, or in the same cycle, is
logged with the data as one error. A DMT read is logged at its
ReadReceipt, because its data goes straight to the requester. A Comp of a DWT
write that carries both a cancel and an error response is logged as
ERR_SUB_RESP.

7. Interrupt
============

An IRQ_STATUS bit is set in the cycle after the registered report of an event
of its kind, from any source, and stays set until software clears it. A W1C
and a new event in the same cycle leave the bit set. ``o_irq`` is a register
that holds the OR of IRQ_STATUS AND IRQ_ENABLE from the previous cycle, so it
rises three cycles after the unit reports the event, or one cycle after the
enable is written.

8. Event Counters
=================

PERFn adds one in every cycle in which the registered report of event ``n``
is present and wraps at 2\ :sup:`32`. A write replaces the count, and an
event whose registered report falls in the cycle of the write is not
counted. The events are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Counter
     - Event
   * - PERF0
     - Request accepted by ingress
   * - PERF1
     - RetryAck sent
   * - PERF2
     - SLC hit
   * - PERF3
     - SLC miss
   * - PERF4
     - Snoop sent
   * - PERF5
     - Snoop filter victim
   * - PERF6
     - Downstream read (ReadNoSnp or ReadNoSnpSep sent, DMT included)
   * - PERF7
     - Downstream write (every write request sent, DWT included)
