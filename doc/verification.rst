==============================
Tenorite-HN Slice Verification
==============================

The slice is verified at its ports by one module-based SystemVerilog
testbench, ``tb_th_home``, built against either the full or the reduced
configuration. Every expected value comes from a transaction-level reference
model written from the interface specification. The RTL is reached only to
read and flip the tag and data arrays, through the paths that the
microarchitecture document gives for testbench access.

1. Testbench Structure
======================

The testbench modules are listed in the following table. Each model keeps the
state of all its nodes in arrays inside one module and serves every node from
one loop per cycle, so the simulator builds one copy of each model's code.

=======================  =====================================================
Module                   Contents
=======================  =====================================================
``tb_th_home``           Clock, reset, watchdog, node wiring, requesters at
                         nodes 40 and 90 outside the clusters, port
                         monitors, directed and random tests, test selection
``th_tb_cluster``        32 cluster caches (UC, UD, SC, SD, I) with silent
                         clean eviction, request issue, retry and PCrdGrant
                         handling, snoop answers and the random request stream
``th_tb_subordinate``    Eight DDR and two persistent-memory subordinates with
                         DMT, DWT, ReadNoSnpSep, ReadReceipt, cancellation,
                         per-address ordering, error injection, a volatile
                         write buffer that a power failure drops, a mode
                         that answers each write with one CompDBIDResp, and
                         a hold on every read until a given cycle
``th_tb_link_mesh``      One credit link per channel between the slice and
                         every node, with a transit time of 2 to 4 cycles
                         drawn per flit, random credit stalls and a hold on
                         the slice's transmit credits
``th_tb_apb``            APB4 requester tasks
``th_tb_checkers``       Model assertions, SF superset, final image, array
                         access and fault injection
``th_tb_seq_check``      Message sequence of every transaction against the
                         flow tables of the interface specification
=======================  =====================================================

Loops over clusters, subordinates, ways and words use variable bounds, and the
array accessors read one entry or one word at a time. Verilator inlines every
task and function at its call site and unrolls loops with constant bounds, so
both rules are needed to keep the generated C++ small.

Each top-level test is started by an initial block of its own, one line per
test, which calls ``select_test`` with the test's name and then the test's
task. The block whose name matches ``+TEST`` runs its test, and every other
block waits forever. A test is inlined into the process that calls it, so one
process that selected every test would become one C++ function of over a
million lines, which Verilator's gate optimization takes about 20 minutes to
process and GCC over 10 GB to compile. A name that no block or more than one
block matches stops the run.

2. Reference Model and Checkers
===============================

``th_ref_pkg`` holds, for every line touched, the list of whole-line versions
in serialization order. A store by a cluster holding the line unique is
ordered at once. An immediate write is a pending version from the cycle its
data leaves the cluster and is ordered at the cycle the slice sends its Comp,
CompDBIDResp, or for DWT the Comp after the subordinate's Comp. The cluster
model takes that cycle from the slice's transmit port as the flit leaves, not
from its arrival, because the mesh can hold a completion behind a later one
for the same line. A Comp that leaves before the write data is ordered when
the data leaves the cluster, which is safe because the slice holds the line
until the data has arrived. Atomics, zero writes and MakeInvalid are ordered
at their last response in the same way. A non-snoopable exclusive store is
still ordered when its completion arrives, because the exclusive monitor of
the model decides there whether it writes. Read data must
equal a version that was the latest at some cycle between the request and the
data, or a pending version whose data had been sent. Lines that were never
written hold a pattern derived from their address.

Each version also holds one poison bit per 64-bit word. A read must return
exactly the poison bits of the version it matches, and the data of every
word that is not poisoned. A partial write keeps the old poison of a word
unless it writes all eight bytes of it. A test that injects a fault gives
the model the line, the word and the number of bits flipped, and the model
applies the error rules of the interface specification. Two flips in an SLC
data word or a write-back pool word poison the word and one is corrected,
while any flip in a line buffer byte poisons its word. The poison then stays
with the line in the SLC and in memory. A cluster that receives poisoned
data keeps the poison with its copy and sends it with every data flit of the
line. Cluster copies are compared with the model in the words that are not
poisoned.

The non-snoopable exclusive monitor of the model keeps, for each LPID, the
line and cycle of its last exclusive ReadNoSnp and, for each line, the
writes that clear entries, each with its writer's LPID and the cycle at
which it is ordered. A load is placed at the cycle its CompData leaves the
slice, a write at its order point above, copy-back data passed dirty at its
CompDBIDResp and an exclusive WriteNoSnp at its completion. Because the
slice holds a line from the pass to these cycles, they order one line's
events as its passes do. A store passes when its LPID's last load was to
its line and no write ordered between that load and the store came from
another LPID or was a passing exclusive store. Immediate and zero writes,
copy-back data in UC_PD or SD_PD with a byte enabled, atomics and passing
exclusive stores are the clearing writes. An immediate write clears at its
order point even when its data is then cancelled, and an atomic clears even
when it writes nothing. A store held in a cluster cache clears nothing until
copy-back data passes it dirty. Snoop data and MakeInvalid clear nothing,
and a reset clears every entry. A ReadNoSnp with Excl answered with the
subordinate's DERR or NDERR in place of EXOK still sets its entry, and a
passing store answered with such an error still clears. The cluster
model keeps one non-snoopable exclusive per LPID open at a time, as a core
does, because the order in which the slice passes two of them to different
lines is not seen at the ports.

An allocating fill answered with an error gives a version that holds the
memory line with every word poisoned. Its data is still compared, because
the way holds the line that the fill wrote and only its poison bits mark the
error.

The checkers are given in the following table.

=====================  ======================================================
Check                  Rule
=====================  ======================================================
Read data              Every CompData matches the model (above)
Single writer          The mirror of all cluster states has at most one
                       unique or dirty copy per line, checked at every state
                       change and asserted every cycle
Completion             Every request completes within 20,000 cycles
                       (``+COMPLETION_BOUND``)
SF superset            ``+SF_CHECK``: every held line has a valid SF entry
                       listing each holder
SF at random cycles    ``+SF_RANDOM_CHECK``: every 40 to 400 cycles, under
                       traffic, each holder of each line is listed, or is
                       excused as below. A test fails if no such check ran
                       while requests were open
Races drawn            ``+EXPECT_RACES``: the run drew at least one silent
                       eviction, one snoop meeting a copy-back and one
                       copy-back sent in I
Final image            ``+IMAGE_CHECK``: with no dirty cluster copy, a valid
                       SLC copy holds the latest version, and memory does
                       unless the SLC copy is dirty. Every valid cluster copy
                       holds the latest version in every test
Credits                Every RetryAck is matched by exactly one PCrdGrant
Message sequences      Every transaction takes one legal sequence of its
                       flow (section 3)
Memory target          Every downstream request reaches the subordinate that
                       DDR_INTERLEAVE and the PMEM windows, as last written
                       over APB, give for its line
=====================  ======================================================

The SF check reads each entry from the bank write buffer when the buffer
holds its row, otherwise from the RAM model. Under traffic a snoop decided at
P3 reaches its cluster a few cycles after the SF row dropped that cluster, so
a periodic check reports a missing presence bit only after seeing it at three
checks in a row (2,000 cycles apart). The check at the end of a test, after
the slice has been idle, is exact. The random-cycle check excuses a missing
holder while the holder's own copy-back or Evict is open, while an
invalidating snoop to it is in flight, or when such a snoop leaves the slice
within 5,000 cycles of the check.

The read-data, single-writer and final image checks are each shown to fail
by a self-test, which injects one fault into what its check observes and
leaves the slice and its traffic untouched. In a self-test a failed check is
counted instead of stopping the run, and ``a_model`` and ``a_swmr`` count
the cycles on which they failed. The test compares the counts of all three
checks and the first report with the expected ones, clears them, and then
ends as every other test does, with the checks stopping the run again. Each
self-test is listed twice, with and without ``+INJECT_FAULT``. The run
without the fault must report nothing, and the run with it exactly the
report given in the following table, with a count of zero for the other two
checks.

==================  ==========================  ==========================  ==========================
Test                Stimulus                    Fault                       Expected report
==================  ==========================  ==========================  ==========================
selftest_read_data  Clusters 1, 2 and 3 send    Cluster 2 gives the model   One model error, naming
                    ReadShared to an untouched  its CompData with bit 77    cluster 2 and the line,
                    line in turn                flipped and keeps the line  with the line's initial
                                                as received                 pattern as its latest
                                                                            version. ``a_model``
                                                                            fails, and three reads
                                                                            are checked
selftest_swmr       Cluster 4 takes a line UC   Cluster 4 answers its       One break, "2 copies, 2
                    with ReadUnique, then       snoop with I but keeps its  unique, 0 dirty after
                    cluster 5 sends ReadUnique  UC copy                     cluster 5 went UC" on the
                                                                            line, and ``a_swmr``
                                                                            fails
selftest_image      A WriteUniqueFull, which    The subordinate shows the   One failure, "memory line
                    does not allocate, writes   checkers the first line     differs from the model"
                    one line down, and a        with bit 200 flipped and    on the first line, which
                    WriteEvictFull leaves       still serves the slice the  holds the model's latest
                    another clean in the SLC    true line                   version with bit 200
                                                                            flipped. Two lines are
                                                                            checked, one in the SLC
==================  ==========================  ==========================  ==========================

The three runs with the fault were also made on the reduced build of a
scratch copy of the testbench, in which ``check_read`` never calls
``model_fail``, ``set_state`` never counts a break and the image check never
compares memory. Each run failed on the count of its own check, with "0
model errors, expected 1", "0 SWMR breaks, expected 1" and "0 image
failures, expected 1".

The cluster model drops half the clean lines that the random stream evicts
without sending Evict. With ``+CB_RACE_PCT=n``, each request of the random
stream makes every other holder of its line start a copy-back (WriteBackFull
or WriteEvictFull) at once with probability n percent, so the copy-back and
the snoop the request causes meet in both orders.

The random stream draws every request opcode of the cluster model except
the persist CMOs and the combined write-plus-CMO requests. Atomics, the zero
writes and WriteUniqueFullStash join it with ``+FEATURE_WEIGHT=n``, and
CleanSharedPersist, CleanSharedPersistSep and the fifteen combined forms
with ``+PERSIST_WEIGHT=n``, each at weight n. With ``+EXCL_PCT=n``, n percent
of the ReadNoSnp, ReadClean, ReadNotSharedDirty, ReadShared,
ReadPreferUnique, CleanUnique, MakeReadUnique, WriteNoSnpFull and
WriteNoSnpPtl requests carry Excl and one of the two LPIDs of their cluster.
Each exclusive load is followed, once it completes and before any other
request of its cluster, by an exclusive store of the same LPID to the same
line. A ReadNoSnp is followed by WriteNoSnpFull or WriteNoSnpPtl, and a
snoopable load by CleanUnique or MakeReadUnique, which the cluster sends
only while it holds a shared copy and performs locally on a unique one.
The exclusive stores drawn on their own mostly fail, and the paired ones
can pass. On the four lines of random_hot nearly every cluster has a request
waiting for each line, so a paired store is ordered behind clearing writes
or invalidating requests of other clusters and fails. The passes of the
random stream therefore come from random_wide. The model prints the
requests it sent per opcode at the end of every test, and the exclusive
passes, fails and pairs.
A test command for an immediate write or an exclusive store can also mark
words of its data poisoned, or send the data with no byte enabled.

Each link partner returns transmit credits until the slice holds the 15 it
can count. ``+TX_CREDITS_<CHANNEL>=n`` (for example ``+TX_CREDITS_SNP=1``)
limits the credits that the partner of one transmit channel keeps
outstanding, so with n = 1 the next credit is returned in the cycle after the
slice spends the last one. A test can also stop a partner from returning
credits for a window of cycles, and hold the request flits of one source in
the mesh, so that a later request of another cluster passes first. The
non-cluster requester is node 40 unless a test moves it to a subordinate's
node ID. Its data flits then share that node's port with the subordinate,
which must be idle.

The MAINT register is checked with OP, SET and WAY read as RW fields that keep
their last written values after the command finishes.

3. Message Sequence Checker
===========================

3.1 Observation
---------------

``th_tb_seq_check`` sees every flit on the seven channel ports of the slice
and every flit that the mesh delivers from one testbench node to another
(DMT and Sep data, the subordinate's DBIDResp for DWT, DWT write data and
DCT CompData). It keeps one record per transaction and files each message
under it by the identifiers of the specification's field table (section 2.9
of the interface specification). The keys are given in the following table.

=============================  ==============================================
Message                        Transaction found by
=============================  ==============================================
Request                        Opens a record for {SrcID, TxnID}
Response or CompData to R      {TgtID, TxnID}. The DBID names the tracker
Snoop                          FwdNID and FwdTxnID, as the newest open
                               request of that node and TxnID on the snoop's
                               line. FwdNID the slice opens a
                               back-invalidation record on the tracker, or
                               adds to the one whose fan-out is still being
                               sent on the line
Snoop answer, CompAck, write   The tracker in TxnID
data to the slice
Write data to DBID 0xFF        The error responder's open write of the
                               sending node, which may have a subordinate's
                               node ID
Downstream request             ReturnNID and ReturnTxnID for DMT, Sep and
                               DWT. Otherwise ReturnTxnID, where a
                               write-back entry opens an SLC write-back
                               record and a tracker index names the
                               transaction that holds that tracker
Subordinate response and data  The downstream TxnID. DMT and Sep data among
                               the request's own reads, since the entry may
                               be reused once ReadReceipt has arrived
Data to a subordinate          The DBID that the subordinate gave
=============================  ==============================================

A tracker belongs to a transaction from the first snoop or response that
names it. A slice-bound downstream request with ReturnTxnID k is charged to
that holder when the holder is on the request's line, has its QoS, has not
let the line go and still has room for the request. Otherwise the request is
filed under a placeholder for tracker k on its line. The next transaction on
that line that tracker k is seen to serve takes over the placeholder with
everything filed under it, and a placeholder left at the end of the test is
an error. A second write down or persist CMO of one transaction therefore
fails the test, whatever its QoS. A tracker that is named by a new
transaction while its previous holder still waits for a snoop answer is an
error, and so is a request whose snoops and responses name two trackers.

A transaction has room for a message when some row of its flow still
allows one more of that kind and every step that the message must follow
has been seen. A downstream request is counted together with the
subordinate answers it is owed, so a transaction that has already sent a
step those answers must precede (CompCMO of a combined write, the persist
CMO, the Comp of a CMO that wrote dirty data down) has no room for another
write or read.

The ports do not show when a transaction lets its line go, so the checker
takes it from two later events. The first is another transaction of the
line receiving its first response from the slice, or its first DMT, Sep or
DWT request, after this one did, because the next pass on the line follows
the release (section 6.1 of the interface specification). The second is
this transaction's tracker being named by another transaction. A write down
or persist CMO is never charged to a holder after either event.

A holder that already matches a complete row can have room for a write down
or read that belongs to the next transaction of its tracker on the same
line, because rows of both flows allow it. Such a request is charged to the
holder, and it moves to the next transaction when one of the two matches no
row at its close and the move makes it match. A message that no open
transaction expects is an error at once. A record is checked when the test
ends, or earlier once it matches a legal sequence and has been quiet for
5,000 cycles.

3.2 Flow tables
---------------

Every flow and condition of section 4 of the interface specification is one
row of a table in the checker. A row lists steps, each naming a message kind
with its allowed Resp values, a count (once, at most once, any, at least
once, or once exactly when the request set ExpCompAck) and the steps whose
every message it must follow. Orders that the specification leaves free are
simply not listed, and a message kind that no step names breaks the row.
The rows are given in the following table.

==========================  ===================================================
Flow                        Conditions
==========================  ===================================================
SharedRead                  No others (SLC, memory, DMT), sharers (SLC,
                            memory), owner with DCT, DCT fallback (dirty, SLC,
                            memory), owner without DCT (snoop data, SLC,
                            memory)
UniqueRead                  No others (SLC, memory, DMT), owner with DCT, DCT
                            fallback (dirty, SLC, memory, DMT), others (dirty
                            data, clean data, SLC, memory, DMT)
OnceRead                    No owner (SLC, memory, DMT, Sep), owner with DCT,
                            DCT fallback (dirty, SLC, memory), owner without
                            DCT (snoop data, SLC, memory)
ReadNoSnp                   SLC, memory, DMT, Sep
CleanUnique, MakeUnique     No others, others, and for CleanUnique dirty data
ExclCleanUnique             CleanUnique with Excl: the CleanUnique rows, and
                            failed (Comp I, CompAck, no snoop)
ExclUniqueRead              MakeReadUnique with Excl: the UniqueRead rows
                            without DCT or DMT, and every SharedRead row
Evict, StashOnce            Evict, with and without the stash snoop
CleanShared,                No dirty data, dirty data (to the SLC or written
CleanInvalid, MakeInvalid   down), invalidate
CleanSharedPersist(Sep)     Comp after CompCMO and Persist, Comp then
                            Persist, CompPersist
WriteNoSnp, WriteUnique     DWT, DWT cancelled, no snoops or snoops (SLC,
                            written down, allocated, cancelled, cancelled
                            and allocated), ordered
WriteZero,                  As the immediate writes without data, and with
WriteUniqueFullStash        the stash snoop after Comp
CopyBack                    Kept or dropped, written down, allocated and
                            filled from memory
CopyBackPtl                 WriteBackPtl: the CopyBack rows, and allocated
                            with one memory read from the pass on
WriteEvictOrEvict           Comp and CompAck
WriteCmo, WritePersistCmo   Write, then CompCMO, or CompCMO and Persist, or
                            CompPersist, with and without DWT. A DWT write
                            may follow snoops of clean sharers. A copy-back
                            persist form with nothing dirty sends its
                            CleanSharedPersistSep with no write down. A
                            copy-back CleanSh or CleanShPerSep form whose
                            requester has lost the line adds SnpCleanShared
                            to the other listed clusters, with or without
                            dirty data, before CompCMO or the persist CMO
AtomicLoad, AtomicStore     SLC or snoop data, memory
BackInvalidation,           The slice's own flows: snoops with or without
SlcWriteBack                dirty data, and a write down
Retry, ErrorResponder       RetryAck, and the error responder's Comp or
                            CompDBIDResp
==========================  ===================================================

The SF and SLC state that selects a condition is not visible at the ports,
so the checker accepts any row of the request's flow. A directed test can
name the condition (or several) that its request must take and the clusters
it must snoop (``u_seq.expect_next``), and fails when another legal row is
seen.

3.3 Field checks
----------------

The checker also checks the fields of each message as it arrives. The checks
are given in the following table.

=======================  =====================================================
Message                  Checks
=======================  =====================================================
Responses to R           TxnID of R, one tracker DBID per transaction, QoS of
                         the request, RespErr OK (EXOK only for Excl, NDERR
                         only from the error responder). The error responder
                         answers with DBID 0xFF, and with CompDBIDResp
                         exactly for the opcodes that carry write data
CompData to R            HomeNID, all bytes enabled except for atomics
Snoops                   SrcID, TxnID the tracker, never to R except for
                         atomics, one open snoop per cluster, DoNotGoToSD on
                         every non-forwarding snoop, FwdNID and FwdTxnID of
                         R, or of the slice with FwdTxnID 0 and no
                         forwarding, StashNID on stash snoops
Snoop answers            From a snooped cluster, allowed by the snoop
                         opcode's row of the snoop table, and with data to
                         SnpOnce and SnpCleanShared from a cluster last seen
                         holding the line dirty (UD granted, SD kept, no
                         copy-back since)
DCT and DMT data         TxnID of R, HomeNID, DBID the tracker (DCT) or the
                         downstream TxnID (DMT), Resp UC from a subordinate
Write data from R        TxnID the DBID given, byte enables inside the window
                         and whole for line-sized writes, none on
                         WriteDataCancel and CopyBackWrData Resp I
Downstream requests      Target a subordinate, TxnID 0x80 plus an index not in
                         use, ReturnNID the slice unless DMT, Sep or DWT,
                         ReturnTxnID a tracker or a write-back entry when
                         ReturnNID is the slice, a write-back entry only on
                         a write and not again before its data was sent,
                         ExpCompAck on DMT, QoS of the request (0xF for the
                         slice's own flows)
Downstream write data    Full for WriteNoSnpFull, not full for WriteNoSnpPtl
                         (none enabled when the requester enabled none), one
                         flit after the subordinate's DBIDResp
Subordinate responses    Each once, in the form the request allows
PCrdGrant                Fields, and only for a class with a retry waiting
=======================  =====================================================

3.4 Results
-----------

At the end of each test the checker prints the number of transactions
checked under each flow and condition, and any error fails the test. The
plusarg ``+SEQ_REPORT_ONLY=name[,name]`` turns the errors of the named flows,
or of the named single checks, into reports. It is given on a test line
whose only failure is a design fault already filed, so that the line keeps
the rest of its checks. ``+SEQ_TRACE_LINE=addr`` prints, for one line
address, every message with the transaction it was filed under, the port
fields of every flit (QoS, TxnID, DBID, ReturnNID, ReturnTxnID, FwdNID and
FwdTxnID) and every downstream request that moves from one transaction to
another. The named checks are given in the following table.

=================  ==========================================================
Name               Check
=================  ==========================================================
DmtExpCompAck      A DMT ReadNoSnp sets ExpCompAck
SliceFlowQos       Snoops and downstream requests of the slice's own flows
                   carry QoS 0xF
=================  ==========================================================

3.5 Failing on purpose
----------------------

The checker and the MakeReadUnique tests were run on a scratch copy of the
testbench, with the reduced build, to show that each fails a test that is
otherwise clean. The runs and their results are given in the following
table.

==================================  =======================  ===========================================
Change in the scratch copy          Run                      Result
==================================  =======================  ===========================================
The subordinate model drops the     rs_dmt, seed 3           FAIL: "DMT read without data, ReadReceipt
ReadReceipt of its first DMT read                            or CompAck" and no legal sequence. The
                                                             same run without the drop passes
flow_rs_dmt expects "no others,     flow_rs_dmt,             FAIL: "saw legal condition 'no others,
memory" for its first read          seed 102                 DMT', expected 'no others, memory'"
mru_sc_owner_sd_nodct expects       mru_sc_owner_sd_nodct,   FAIL: "saw legal condition 'others,
"others, clean data" for both       seed 661                 dirty data', expected 'others, clean
MakeReadUniques                                              data'" on both lines
mru_sc_owner_sd_dct expects         mru_sc_owner_sd_dct,     FAIL: "cluster 1 holds 00000600902 in UD,
cluster 1 in UC after its           seed 660                 expected UC"
MakeReadUnique
==================================  =======================  ===========================================

The first two runs used ``+SEQ_REPORT_ONLY=DmtExpCompAck,SliceFlowQos`` so
that only the deliberate fault was counted. The last two used no such
option.

The unit test ``seq_check`` (``dv/unit/seq``) drives the checker alone
with port traces written by hand after runs of the slice, and each trace
must end with its own count of errors. The traces carry the fields of
section 2.9 of the interface specification, with FwdNID and FwdTxnID on
every snoop and the owner in every slice-bound ReturnTxnID. They are given
in the following table.

======  ==============================================================  ======
Trace   Messages                                                        Errors
======  ==============================================================  ======
zero    Two WriteNoSnpZero of one QoS. Each write down leaves the       0
        cycle after its own CompDBIDResp while the other waits
zero3   Four such writes in the order of random_hot seed 405, the last  0
        two write downs ahead of the CompDBIDResp that names their
        tracker
bi      A back-invalidation SnpCleanInvalid (FwdNID the slice) on       0
        tracker 2 while a QoS 0xF CleanUnique waits, which then
        completes on tracker 19 without a snoop
dirty   As bi, with dirty data in the answer and its write down on      0
        tracker 1
swap    Two CleanUniques of one QoS, the later arrival passing first    0
ru2     Two ReadUniques of one QoS, the later arrival passing first,    0
        each snooping before its CompData names the tracker
wu      WriteUniqueFull with DBIDResp before its snoop, and a           0
        CleanUnique of the same QoS waiting behind it
dct     Two ReadShareds of one QoS served by DCT, the later arrival     0
        first
victim  A QoS 0xF WriteNoSnpZero and then an SLC write-back of its      0
        line from write-back entry 3
wrong   A CleanUnique whose own snoop is sent on tracker 2 while its    1
        Comp names tracker 19
twice   A QoS 0xF WriteNoSnpZero that sends its write down twice        1
======  ==============================================================  ======

4. Fault Injection
==================

The checkers flip single bits in the array models. Bit positions count from
the least significant end of one entry or word, as given in the following
table.

============  =============================  ================================
Array         Field                          Position
============  =============================  ================================
SF tag        tag                            6 + 32 = 38 and up
SLC tag       valid, dirty                   1, 0
SLC tag       tag                            2 and up
SLC data      data, poison, check            0 to 63, 64, 65 to 72
Pool data     data, poison, check            0 to 63, 64, 65 to 72
Line buffer   word w, byte poison, parity    w*64 to w*64+63, 512 to 575,
                                             576 to 639
============  =============================  ================================

The write-back pool is ``u_mem.u_pool.u_ram.mem``, one 584-bit row per entry with
word ``w`` at bits ``[w*73 +: 73]``. A pool row lives only from its fill to its
read, so a test flips it in the cycle after the fill lands. A stuck bit is
modelled by forcing the bit into the RAM copy of its row on every falling
clock edge.

A line buffer row is ``u_dbuf.g_copy[c].g_plane[p].u_ram.mem[row]``, with the
row equal to the tracker index. The receive plane (p = 0) has one copy per
read port. Because the tracker of a request is not visible at the ports,
err_dbuf_parity flips the bit in every row of both receive-plane copies,
after the requester's data has been written and before the subordinate's
DBIDResp lets the slice read the line. Rows of idle trackers hold no valid
byte, so their flipped bits are never checked.

A flip is applied after the slice has been idle long enough for the bank
write buffers to drain, because a flip into the RAM copy of a buffered row
would be overwritten. Every uncorrectable flip is then given to the reference
model (section 2), and the poisoned line is read back with a checked
ReadShared, which must reach the model as a poisoned read.

5. Test List
============

The top-level tests are listed in ``dv/tests/cases/top_tests.txt`` and run by
``make test``. They are given in the following table. A measurement test
prints its figure and fails when the figure misses its target.

======================  ===================================================  ========  =====
Test                    Covers                                               Build     Seed
======================  ===================================================  ========  =====
smoke                   ReadShared to an idle slice, ID register             both      1, 2
rs_dmt                  ReadShared SF and SLC miss with DMT                  full      3
rs_owner_dct            DCT from a dirty owner, owner kept                   full      4
rs_owner_evicted        DCT fallback after a silent clean eviction           full      5
rs_sharers_slc_dirty    Sharers without owner, SLC dirty hit                 full      6
rs_slc_hit              SLC clean hit                                        full      7
wu_dwt                  WriteUniqueFull with DWT                             full      8
wu_snoop                WriteUnique with snooped sharers and owner           full      9
wu_slc                  Immediate writes to clean and dirty SLC copies       reduced   10
wb_race                 WriteBackFull racing snoops, credit stalls           full      11
bi_conflict             SF back-invalidation under set conflicts             reduced   12
retry                   Saturation, RetryAck and PCrdGrant accounting        reduced   13
nonclust                Request from a non-cluster node                      reduced   14
reset_mid               Reset in mid-traffic, access after reset             both      15, 512
random_hot              Random traffic on a hot set, SF and image checks     full      16
random_wide             Random traffic on a wide set, SF and image checks    reduced   17
slc_hit_latency         SLC hit latency against 14 cycles                    full      18
reset_maint             Maintenance written in the first cycle after reset   both      19, 513
rs_owner_no_dct         DCT disabled, dirty write-back after the snoop       full      20
err_single              Single-bit flips in SLC data, poison, SLC tag and    both      21, 501
                        SF tag, corrected data and the error log
dct_latency             DCT snoop latency against 8 cycles, alone and        both      22, 685
                        during a back-invalidation that snoops all 32
                        clusters, with the read sent one cycle later in
                        each trial until it reaches rx_req after the last
                        snoop of the broadcast. The read's line is in an
                        SF and SLC set of its own
ru_sharers              ReadUnique from one of 32 sharers                    reduced   23
err_flip                Single and double flips in SLC data, poison, check   both      301, 503
                        bits, SLC and SF tags and the write-back pool, with
                        poisoned reads checked by the model, the log, the
                        counts, the scrub and the interrupt
err_sub_resp            Subordinate DERR on DMT and slice reads, slice and   both      302, 504
                        DWT writes, DWT cancel, malformed and non-cluster
                        requests, each logged with its line and node
err_stuck_tag           Stuck SLC and SF tag bits under traffic to other     both      303, 505
                        sets, ending in ERR_TAG_HARD
err_partition           Four partition groups with distinct masks, masks     both      304, 506
                        rotated in mid-traffic and an empty mask, checked
                        in the SLC tag RAM
err_reset_mid           Reset in mid-traffic while errors are logged, APB    both      305, 507
                        access in the first cycle after reset
err_resp_pass           Subordinate DERR passed in the slice's CompData      both      306, 508
err_write_cancel        WriteDataCancel to the slice, logged, line           both      307, 509
                        unchanged
err_dbuf_parity         A line buffer bit flipped between a write's data     both      308, 510
                        and its write down: poison in memory and on a
                        later checked read, SOURCE 6 in the log, UE_COUNT
err_fallback_data       Single and double flips in the SLC data read for a   both      309, 511
                        DCT fallback: corrected or poisoned data checked by
                        the model, log and counts
err_write_reuse         Writes answered with an error, then more flows than  both      58, 502
                        trackers, every read checked
err_persist_resp        Subordinate DERR in the CompCMO or CompPersist of a  both      522, 523
                        CleanSharedPersist to each persistent region and to
                        DDR, passed in the Comp and logged with the line
                        and the subordinate
err_data_timeout        Write from a non-cluster node whose data never       both      524, 525
                        comes: ERR_DATA_TIMEOUT after 1,024 cycles, and a
                        cluster read queued behind it completes
reset_maint_err         Reset while a set/way command waits and the error    both      534, 535
                        log holds a record, under traffic. Reset values in
                        the first cycle after reset, a request queued in
                        that cycle, the dropped command never reported
reset_release           Reset pulses of four cycles and of one cycle in      both      707, 708
                        mid-traffic with an APB read pending across each,
                        port outputs, APB completion and first receive
                        credits against the cycles of interface section 1.1
maint_clean,            One set/way command on a clean line, a dirty line,   both      310 to
maint_invalidate,       a line with a read in flight and an empty set, and             312, 518
maint_clean_invalidate  refused commands (section 5.1)                                 to 520
maint_sweep             A command of each kind written halfway through the   both      313, 314
                        tag sweep after reset
maint_first_cycle       The same, written in the first cycle after reset     both      315, 521
maint_busy_line         A clean-and-invalidate on a line that six clusters   both      532, 533
                        keep busy, against the bound of section 5.1. The               654, 655
                        variant maint_busy_line_victims adds dirty SLC
                        victims in nearly every cycle
maint_busy_wb           A clean and a clean-and-invalidate of a dirty line   both      670, 671
                        with the write-back's Comp held: BUSY set until
                        the Comp, then clear within 8 cycles
maint_pool_full         A clean and a clean-and-invalidate that find every   both      660, 661
                        write-back entry taken (section 5.1)
maint_hold_other_line   A clean-and-invalidate on a line that six clusters   both      672, 673
                        keep busy, with a new request to the line and an
                        SLC hit to another line queued behind it. BUSY and
                        the hit's CompData against the hold bound
maint_hold_pool_full    A clean-and-invalidate that finds its way locked by  reduced   674
                        open reads and every write-back entry taken
reg_fields_effect       ID, BUILD, APB rules, the error record, CE_COUNT,    both      526, 527
                        UE_COUNT, IRQ_ENABLE, IRQ_STATUS and PERF0 to 7
                        (section 5.2)
reg_perf_dwt            PERF7 for the WriteNoSnpFull of a DWT write          both      536, 537
reg_qos_reserve         Each QOS_RESERVE class field, seen in the retries    both      528, 529
                        of a burst of another class
reg_retry_age           RETRY_AGE above and below the wait of a retry,       both      530, 531
                        seen in the grant order
reg_ddr_interleave      Each DDR_INTERLEAVE.SHIFT value: the read, write     both      538, 539
                        and write-back of a line on every channel
reg_pmem_windows        Moved, empty, one-line, overlapping and top-ending   both      540, 541
                        PMEM windows: lines inside and just outside
reg_pmem_persist        Persist CMOs and combined persist writes to moved    both      542, 543
                        windows and to DDR
reg_map_change          A line moved between requests by the windows and     both      544, 545
                        SHIFT, and a set/way clean after the move
mt_zero_clean_slc,      Directed tests for mutant rows (section 9)           both      401 to
mt_no_snp_sf,                                                                          404, 514
mt_tag_scrub_miss,                                                                     to 517
mt_slc_counts
mt_wb_park              Victims parked on the write-back list by a full      reduced   406, 407
                        pool, then a victim with the pool empty (section 9)
selftest_read_data,     Checker self-tests with and without an injected      reduced   701 to
selftest_swmr,          fault (section 2)                                              706
selftest_image
======================  ===================================================  ========  =====

A test that fails because of the design stays in the list marked
``xfail=<tag>`` and is listed as a known issue in the README. The tag names
the one shortfall that the test may report. When that shortfall is the only
fault, the test runs every other check of its own and of the end of the test,
then prints one line ``SHORTFALL <tag>: <figure>`` in place of ``PASS`` and
exits normally. A bare ``xfail`` names no shortfall and always fails. The
results of a listed line are given in the following table.

======  =====================================================================
Result  Run of an ``xfail=<tag>`` line
======  =====================================================================
XPASS   Exit status 0 and a ``PASS`` line
XFAIL   Exit status 0, exactly one ``SHORTFALL`` line, which carries the
        listed tag, and no ``%Error``, ``%Fatal`` or failed assertion
FAIL    Anything else, such as a bound, order or drain check, an assertion,
        the watchdog, a time-out or a crash
======  =====================================================================

The random and model-based lines added for copy-backs and races are given in
the following table. The random lines run 3,000 requests with all checks on,
``+SF_RANDOM_CHECK`` included.

========================  ===================================================  ========  ======
Test                      Covers                                               Build     Seed
========================  ===================================================  ========  ======
random_wide               Full opcode mix on the wide set                      reduced   17, 18
random_hot, random_wide   Copy-backs started to race snoops                    reduced   60, 61
                          (``+CB_RACE_PCT=30``), silent evictions,
                          ``+EXPECT_RACES``
random_wide               Every request races copy-backs                       reduced   62
                          (``+CB_RACE_PCT=100``), 6,000 requests, so that
                          fill reads of allocated copy-backs in state I meet
                          requests queued on the line
copy_back_conflicts       Every copy-back kind and Evict in three full SF      reduced   57
                          sets and one full SLC set, SF checked at random
                          cycles
bfm_opcodes               Every cluster opcode from every pair of requester    reduced   59
                          and other-holder states
cb_ptl_state_i            An allocating WriteBackPtl whose data arrives with   both      658, 659
                          Resp I after a CleanShared and after a DCT
                          fallback took the owner's dirty data, so one memory
                          read must fill the way
bi_same_tracker_twice     A line back-invalidated with a clean answer, then    reduced   658
                          read by two clusters and back-invalidated with
                          I_PD data that is written down, on the same
                          internal tracker within 5,000 cycles. Rounds with
                          0 to 3 other back-invalidations between the two
                          repeat until a port monitor sees this, at most 16
                          times. Image and SF checked at the end
model_park_unused         Misses into six full SF sets with slow snoops, then  reduced   660
                          a copy-back frees a way in each set, so woken
                          passes hand their reserved tracker back. Every
                          miss completes and no tracker is busy once the
                          slice is idle
model_bi_serial           Twenty SLC hits into full SF sets sent together,     reduced   661
                          each needing a back-invalidation. A hit that is
                          not retried completes within 160 cycles, and a
                          retry within the retry bound
pipe_reserved_owner       Review finding C8. Three reads into full SF sets     reduced   730 to
                          start the list of passes parked on trackers, eight             732
                          reads of a line L park behind them, and a copy-back
                          sends L to the write-back pool with a ninth read of
                          L waiting behind the entry. L is dirty in the SLC
                          and absent from its full SF set, snoops take 300 to
                          400 cycles and the takers' memory reads 1,500 more.
                          Every request must complete within a bound from
                          these delays (9,500 cycles with eight readers),
                          then the copies, SF and image are checked. Seed 732
                          holds the write-back 2,500 cycles, so the readers
                          take their reserved trackers before the owner
                          parks. Seed 731 runs four readers, which the frees
                          in flight outnumber. Seeds 730 and 732 stopped on
                          RTL in which a waiter kept its reservation. Should
                          the bound expire, the test sends reads of other
                          lines one at a time until no pass is parked, runs
                          the end checks and reports a shortfall
r37_snoop_txn_ids         Two back-invalidations in flight at once, then a     reduced   675
                          stash snoop after Comp and a forwarding snoop of
                          the requester's next request on the same TxnID.
                          Every snoop's fields and every answer's TxnID
                          checked at the ports
r41_sub_write_timing      Immediate, WriteNoSnp and copy-back writes and SLC   reduced   676
                          victims with ``+SUB_WRITE_LATENCY``: DBIDResp and
                          Comp of every write at the subordinate ports, and
                          each write-back entry from its write to its data
c3_grant_run              Every cluster keeps eight wide-set retry-mix         full      677
                          requests open, two of class 3, so 64 class-3
                          requests compete for the 32 trackers of their
                          reservation. Grant runs and the grants each class-3
                          re-send meets, with the waits to acceptance against
                          the retry bounds. Its shortfall is that no class-3
                          re-send met a run of more than 14 grants
c3_mix_start              The wide-set retry mix of section 9.3, started from  full      690
                          idle and driven for 3,000 cycles, with every
                          cluster keeping two class-3 requests open, so that
                          class-3 requests are retried. Every class-3 wait
                          from the first RetryAck to acceptance against 200
                          cycles, the other classes against 1,500
c3_idle_starts            The retry mix over 50,000 lines (below), started     full      720,
                          24 times from idle and driven for 1,800 cycles                 721,
                          each time, with the SLC and SF kept between starts.            722
                          Every class-3 wait from the first RetryAck to
                          acceptance against 200 cycles, the other classes
                          against 1,500, the SF at every idle point and the
                          memory image at the end
c3_behind_own_write       At the full build's floors, with class 3 holding 31  full      723
                          trackers and classes 0 to 2 holding 80 with
                          retries waiting, cluster 5's class-3 WriteUniqueFull
                          (no snoop, no DWT) completes at the cluster and its
                          next class-3 request is retried while the write's
                          tracker still waits for the subordinate. The grant
                          after that tracker frees, the re-send and the waits
                          against section 7.3 of the interface specification
c7_copy_back_owner        Combined copy-backs from a sharer and from the SD    reduced   678
                          owner with the CMO class on, and a WriteBackFull
                          from the owner, then reads that show the SF
retry_store_overflow      Every cluster keeps 32 (or 16) ReadShared open with  both      690,
                          random classes while the subordinates hold every               691,
                          read for 2,600 cycles, so more retries wait than               695,
                          the class queues hold. Every request completes,                696
                          and grants follow RetryAck order where section 7.2
                          of the interface specification requires it. Seeds
                          690 and 691 run the reduced build, 695 and 696 the
                          full build
p5_overflow_no_head       Class 0 fills the retry store, then class 3 has      reduced   697
                          three retries queued and the rest in overflow.
                          Grant rule 2 checked at the ports while class 3
                          has no queue head (below)
malformed_size6_offset    Every opcode with Size 6 and offset 8 (line          reduced   692
                          opcodes) or 32 (the others) while another cluster
                          holds the line: the error responder's answer,
                          ERR_MALFORMED, and no snoop, downstream request,
                          SF or SLC change
malformed_weoe            WriteEvictOrEvict with Size 5 from cluster 2 and     reduced   693
                          from node 90: Comp with NDERR, and the refused
                          request behind it answered within 100 cycles
err_timeout_from_send     The error responder's data window (below)            reduced   694
========================  ===================================================  ========  ======

In c3_idle_starts, every cluster with fewer than 8 requests open sends one
request in each cycle. Its line is drawn uniformly from lines 0 to 49,999,
leaving out lines to which the cluster has a request open, and its class is
drawn as in section 9.3 of the interface specification. A line held UD or
SD is written back with WriteBackFull. A line held UC or SC is evicted with
Evict half of the time, and is otherwise stored to with no request (UC) or
cleaned with CleanShared (SC). The requests sent to other lines are given in
the following table.

=============================  =====
Request                        Share
=============================  =====
ReadShared                     30%
ReadUnique                     25%
ReadOnce, ExpCompAck 0         10%
WriteUniqueFull                15%
WriteUniquePtl of 8 bytes      10%
CleanShared                    5%
AtomicLoad of 8 bytes          5%
=============================  =====

The 50,000 lines place 12 or 13 lines in each SF set, so no
back-invalidation is needed, and overfill the SLC, so dirty victims are
written down. The clusters may hold every line (``+CACHE_LINES=50000``),
so they send no capacity evictions beside the mix. The waits are taken by
the monitor of c3_grant_run, from the first RetryAck on tx_rsp to the cycle
in which the re-send leaves the receive buffer. Class-3 retries are not
required, because a design that reserves a tracker for every class-3
request never retries one. The runs of this release are given in the
following table, with the classes in the order 0, 1, 2 and 3.

====  ===========================  ===========================  =========
Seed  Retried requests             Longest wait (cycles)        Wall time
====  ===========================  ===========================  =========
720   6,711, 5,123, 3,935, 0       660, 649, 574, none          29 s
721   6,816, 5,137, 3,898, 0       633, 630, 577, none          32 s
722   6,837, 5,137, 3,834, 0       642, 642, 575, none          28 s
====  ===========================  ===========================  =========

No class-3 request was retried, out of 1,555, 1,598 and 1,540 sent. The
runs are those of ``.ci/run`` on this release. An earlier RTL, with a
class-3 reservation of 16 trackers, failed on seed 721.
Five class-3 requests of its fifth start were retried, and each waited more
than 200 cycles (306 at most). On that RTL seeds 720 and 722 retried no
class-3 request, and five of seeds 730 to 737, run once outside the list,
failed with class-3 waits of 278 to 299 cycles. All eight passed on the
previous release, with the reservation of one tracker per cluster, without
a class-3 retry.

retry_store_overflow reports a hang when no RetryAck, PCrdGrant or
completion is seen for 3,000 cycles after the reads are released. A retry
counts as queued when fewer than 247 retries wait at the ports, because a
class queue is full only when 255 are taken and up to 8 RetryAcks may not
yet have left. While the oldest waiting retry of a class counts as queued,
the next grant of that class must go to its cluster. The test fails unless
more than 272 retries wait at once at the ports. The store holds 264, and
the margin of eight covers grants that have left the store but not yet
reached tx_rsp. The runs of this release are given in the following table.

=====  =======  ==============  =========  ==========  =============
Seed   Build    Open per        RetryAcks  Most        Cycles after
                cluster                    waiting     the release
=====  =======  ==============  =========  ==========  =============
690    reduced  32              996        996         4,674
691    reduced  16              484        484         2,330
695    full     16              400        400         1,023
696    full     32              912        912         2,030
=====  =======  ==============  =========  ==========  =============

p5_overflow_no_head builds the case of grant rule 2 in which a class has
retries waiting but no queue head, because every one of them is in
overflow. The subordinates hold every read until the release. Clusters 0
to 3 first send one class-0 ReadShared each, which is accepted and whose
CompAck is held for 2,000 cycles after its data, so that class 0 keeps its
reservation through the release. Every cluster then sends 12 ReadShared of
class 0, so class-0 retries fill the store, and then two of class 3. Class
3 is granted its reservation, three of its retries are queued and the rest
are counted in overflow. All reads are then released together, so that
trackers free faster than overflow retries are moved. RETRY_AGE is set to
4,095 and only classes 0 and 3 send, so the pool is never full. A class-0
grant made while class 0 holds at least its reservation therefore takes a
shared tracker that class 3 may also use. With no retry aged, it is legal
only while class 3 has no queue head.

The port monitor counts a retry as queued when fewer than three retries of
its class wait at its RetryAck and all of them are queued. A class-3 retry
is counted in overflow when three queued class-3 retries wait and the store
is full of class 0, which holds once 255 class-0 retries wait and none has
been granted. Class 0 holds at least its accepted first requests plus its
grants minus its CompAcks. Every class-0 grant made while class-3 retries
wait is judged, unless a retry may be aged or class 0 may hold less than
its reservation. The test fails if class 3 then has a queued retry, and it
requires at least one class-0 grant while every waiting class-3 retry is in
overflow. The cycle in which an overflow retry is moved to its queue is not
seen at the ports, so a class-0 grant made after such a move, which rule 2
forbids, is not detected. On seed 697, 64 class-3 retries waited, 57 of
them in overflow. Class 0 was granted four times while class 3 waited only
in overflow, never while class 3 had a queued retry, and no class-0 grant
was left unjudged. Seeds 698 to 700, 710 and 711, run once outside the list,
gave two such grants each.

In err_timeout_from_send the tx_rsp partner first returns no credit until
the slice has spent its 15, and the CompDBIDResp of a malformed
WriteUniqueFull from cluster 3 waits 1,500 cycles for one. Its data follows
at once, and nothing but ERR_MALFORMED may be logged. With tx_rsp free, the
data transit is fixed at 2 cycles and the data is placed on rx_dat at T +
1020, T + 1024 and T + 1025, or never sent, where T is the cycle of the
CompDBIDResp on tx_rsp. Data at T + 1024 or earlier is taken with nothing
logged. Late or missing data is logged as ERR_DATA_TIMEOUT, and ``o_irq``
must rise between T + 1027 and T + 1035. The lower bound is the last window
cycle plus the three cycles from a report to ``o_irq``, and the upper bound
is an allowance of this testbench.

The tests of link credits, refused subordinate node IDs and copy-backs that
lose their line in flight are given in the following table.

======================  ===================================================  ========  ======
Test                    Covers                                               Build     Seed
======================  ===================================================  ========  ======
snp_one_credit          The tx_snp partner keeps one credit outstanding      reduced   690
                        (``+TX_CREDITS_SNP=1``). Clusters 1 to 4 share
                        three lines and write them with WriteUniqueFull,
                        then 400 reads, stores and writes on the three
                        lines at once. Every request must complete
rsp_sep_after_sep_read  Six ReadOnce and ReadNoSnp without ExpCompAck that   reduced   691
                        miss the SLC, with a one-credit tx_req partner
                        (``+TX_CREDITS_REQ=1``) that returns no credit for
                        150 cycles from 0 to 23 cycles after the first
                        request flit. RespSepData must not leave before its
                        ReadNoSnpSep, which the sequence checker's Sep rows
                        check, and at least 24 reads must wait for a credit
dat_refused_sub_node    WriteUniqueFull from nodes 48, 55, 56 and 57, twice  reduced   692
                        each, answered CompDBIDResp NDERR with DBID 0xFF,
                        and the data sent to DBID 0xFF. Each answer within
                        64 cycles, ERR_BAD_SOURCE logged for each write and
                        nothing more after 1,100 cycles
cb_cmo_lost_owner       Cluster 1 holds a line UD and sends a combined       reduced   693
                        copy-back that the mesh holds for 300 cycles, while
                        cluster 2 passes first with ReadUnique
                        (SnpUniqueFwd) or with MakeUnique and a store
                        (SnpMakeInvalid). Its data then arrives with Resp
                        I. WriteBackFullCleanShPerSep and
                        WriteCleanFullCleanShPerSep on a persistent line
                        after each, WriteBackFullCleanSh and
                        WriteCleanFullCleanSh on a DDR line after
                        ReadUnique. Cluster 2 must end clean, one write
                        down must precede CompCMO, Persist or CompPersist
                        (and CleanSharedPersistSep), and memory and the
                        persistent array must hold the latest data
cb_cmo_lost_bytes       Cluster 1 holds a line SC while cluster 2 is the     reduced   699
                        SF owner, and sends WriteBackFullCleanSh or
                        WriteBackFullCleanShPerSep, whose data carries
                        Resp SC with every byte enabled. With cluster 2 in
                        SD and its WriteBackPtl held in the mesh, the
                        owner answers SnpRespDataPtl I_PD, and exactly one
                        WriteNoSnpFull and no WriteNoSnpPtl must precede
                        CompCMO (and CleanSharedPersistSep). With cluster
                        2 in SC, nothing may be written. Memory, the
                        persistent array and a read-back must hold the
                        latest data
======================  ===================================================  ========  ======

In cb_ptl_state_i cluster 1 holds a line UD with a few bytes stored and sends
WriteBackPtl four cycles after cluster 2's request (CleanShared, then
ReadShared with DCT on a second line), so the snoop finds the copy-back in
flight and is answered with SnpRespDataPtl or SnpRespData I_PD. Neither
snooper removes cluster 1 from the SF, so the copy-back still allocates on
its SLC miss, and its data must then carry Resp I with no byte enabled. The
test counts the requests of the line at the subordinate. It expects exactly
one WriteNoSnp (the snooper's write of the dirty bytes) and exactly one
ReadNoSnp after the snooper's data, which is the fill of the allocated way
(interface sections 4.1 and 4.8). The CleanShared case allows no other read.
The ReadShared case does not count reads sent before its CompData, because
the DCT fallback row allows one. The allocated way must then hold the
model's line, a ReadShared from a third cluster must be served by the slice
with no read downstream, and memory must hold the dirty bytes.

Seeds 400 to 460 of random_hot and random_wide were run on the reduced build
with ``+STALL_PCT=20 +REQUESTS=3000 +SF_CHECK +IMAGE_CHECK +FEATURE_WEIGHT=2``,
once as they are and once with ``+CB_RACE_PCT=30 +EXPECT_RACES``. Of the 244
runs, 228 passed. The seeds that failed are kept as lines of the test list
with the same options, and pass on this release. Their first errors on the
earlier RTL are given in the following table.

===========  ================  ===================================  ============================
Test         Copy-back races   Seeds                                First error
===========  ================  ===================================  ============================
random_wide  No                406, 437, 438, 440, 452, 457, 459    Final image: the way of the
                                                                    last atomic's line is stale
                                                                    or poisoned
random_wide  Yes               409, 410, 439                        As above
random_hot   No                405, 415, 452                        Model: a write ordered
                                                                    before a version ordered
                                                                    after it
random_hot   Yes               415, 426, 452                        As above
===========  ================  ===================================  ============================

The image failures all follow an AtomicLoad or AtomicSwap whose old line came
from a memory read and which was the last request to its line. The check
runs 11 cycles after that atomic's CompData, while the result can still be on
its way to the SLC, and the same seeds pass without ``+IMAGE_CHECK``, when
the line is read back through the slice and matches the model. The model
failures came from two completions for one line sent 7 cycles apart to two
clusters and received in the opposite order, while the model still ordered
writes on arrival. With the order taken at the slice's port (section 2), the
random_hot lines with these seeds pass on the reduced build.

Seeds 500 to 530 were also run with ``+PERSIST_WEIGHT=2`` added, on the
reduced build of earlier RTL. Before the checker held rows for the
CleanShPerSep copy-back forms, every random_hot run and 9 of the 31
random_wide runs failed, nearly all on those forms. With the rows added, 59
of the 62 runs passed. random_wide 500 and 525 failed on the final image as
above, and random_wide 514 because the checker filed an SLC write-back under
the WriteUniqueFullCleanSh that allocated the line. random_wide 254 and 525
also failed when the checker charged an SLC write-back to a finished
combined write or persist CMO of the same line. The three seeds are kept as
lines of the test list, which expects them to pass with the checker of
section 3.1.

The flow tests are listed under their own heading. Each one names the
condition that every request it issues must take (section 3.2), and reads
every line it wrote back through a cluster that holds nothing, so the data
is checked against the model, before the final image check. They run on the
reduced build, except where the flow depends on the SF size. They are given
in the following table.

==========================  ==================================================  ========  ========
Test                        Flows and conditions                                Build     Seed
==========================  ==================================================  ========  ========
flow_rs_slc                 ReadShared served by a clean and a dirty SLC copy   reduced   101
flow_rs_dmt                 ReadShared miss with DMT                            reduced   102
flow_rs_memory              ReadShared miss through the slice, DMT disabled     reduced   103
flow_rs_sharers             Owner snooped without DCT, then sharers without     reduced   104
                            owner, from memory and from the SLC
flow_rs_dct                 DCT from a dirty owner, owner kept in SD            reduced   105
flow_rs_dct_fallback        DCT fallback after a silent eviction, from memory   reduced   106
                            and from the SLC
flow_rs_no_dct_dirty        DCT disabled, SC_PD snoop data handed on and        reduced   107
                            written down
flow_ru_dmt                 ReadUnique miss with DMT                            reduced   108
flow_ru_dct                 SnpUniqueFwd from a dirty owner, and its fallback   reduced   109
                            with DMT
flow_ru_others              SnpUnique to an owner and a sharer with dirty       reduced   110
                            data (UD grant), and to clean sharers then DMT
flow_bi_dct                 Back-invalidation in an SF set whose lines are      both      111, 112
                            under DCT reads
flow_wuf_dwt(_ack)          WriteUniqueFull with DWT, without and with CompAck  reduced   113, 114
flow_wuf_no_dwt(_ack)       WriteUniqueFull through the slice, DWT disabled     reduced   115, 116
flow_wuf_slc_dirty(_ack)    WriteUniqueFull into a dirty SLC copy               reduced   117, 118
flow_wuf_snoops(_ack)       WriteUniqueFull with an owner and a sharer          reduced   119, 120
flow_wuf_dwt_snoops(_ack)   WriteUniqueFull with DWT after snooping sharers     reduced   121, 122
flow_copy_back              WriteBackFull, WriteEvictFull and Evict             reduced   123
flow_read_once              ReadOnce forms with Sep, DMT, SLC and memory        reduced   124
flow_read_once_owner        ReadOnce with DCT, without DCT, and DCT fallback    reduced   125
flow_read_no_snp            ReadNoSnp with Sep, DMT, SLC and memory             reduced   126
flow_wup_merge_ptl          WriteUniquePtl merged with SnpRespDataPtl from an   reduced   127
                            owner's WriteBackPtl
flow_wup_wbf_inflight       WriteUniquePtl racing the owner's WriteBackFull,    reduced   128
                            both orders
flow_dwt_cancel_full,       DWT write cancelled after DBIDResp, the cancel      reduced   129, 130
flow_dwt_cancel_ptl         logged and the line unchanged
flow_wuf_ack_late,          WriteUniqueFull without and with DWT whose CompAck  reduced   650, 651
flow_wuf_dwt_ack_late       is held for 400 cycles, with a ReadShared queued
                            behind it that may go downstream only after the
                            CompAck has arrived
flow_wns_dwt_cancel_full,   DWT WriteNoSnpFull and WriteNoSnpPtl with           reduced   652, 653
flow_wns_dwt_cancel_ptl     ExpCompAck cancelled after DBIDResp, the cancel
                            reported in the subordinate's Comp and logged,
                            the line unchanged
flow_clean_unique           CleanUnique with no others, clean sharers and a     reduced   131
                            dirty owner
flow_make_unique            MakeUnique with no others and with sharers          reduced   132
mru_sc_owner_sd_dct         MakeReadUnique from SC with another cluster as SD   both      660, 662
                            owner and DCT enabled, so the owner forwards UD,
                            then a WriteBackFull into a dirty SLC way and a
                            DCT read from the new owner
mru_sc_owner_sd_nodct       The same with DCT disabled, so SnpUnique returns    reduced   661
                            I_PD data that the slice hands on as UD, then a
                            SnpShared whose SC_PD data is written down
flow_evict_stash            Evict, WriteEvictOrEvict, StashOnce with and        reduced   133
                            without a stash target
flow_clean_shared,          CMO over an absent, a clean shared, a dirty owned   reduced   134 to 136
flow_clean_invalid,         and an SLC-dirty line
flow_make_invalid           
flow_<write>_<form>         WriteNoSnpFull, WriteNoSnpPtl, WriteUniqueFull and  reduced   137 to 156
                            WriteUniquePtl, each with DWT, DWT and CompAck,
                            no DWT, no DWT and CompAck, and ordered
==========================  ==================================================  ========  ========

The feature tests check each request at the ports against section 4 of the
interface specification, besides the sequence checker and the model, and
read every line they wrote back through the slice. Their table is given
below. A test among them that fails is listed with its reason in
``top_tests.txt``.

============================  ==================================================  ========  ========
Test                          Covers                                              Build     Seed
============================  ==================================================  ========  ========
at_ops                        Every atomic operation at every size, with signed   reduced   202
                              and unsigned extremes
at_compare32                  AtomicCompare at 32 bytes, passing and failing      reduced   201
at_sd_sharers                 Atomics to a line held SD with two sharers          reduced   203
at_r2_order                   Snooped dirty data before and after the operand     reduced   204
at_slots                      More atomics than atomic slots, in the four QoS     reduced   205
                              classes in turn, because one class can hold only
                              16 trackers of the reduced pool
ex_race, ex_ns_race           Two LPIDs racing exclusive stores, snoopable and    reduced   206, 207
                              non-snoopable
ex_inval                      Exclusive store whose copy is invalidated in        reduced   208
                              flight
ex_ns_broken                  Non-snoopable pair broken by another write          reduced   209
ex_cb_owner                   Monitor entries under clean and dirty copy-backs    reduced   217
                              from the SF owner, and a clean copy-back racing
                              the store
ex_lpid_clear                 Writes of the other LPID of the same cluster, of    both      660, 662
                              another cluster and passing exclusive stores
                              clear an entry: every write form, zero write,
                              atomic and dirty copy-back, a second store and a
                              load of another line
ex_lpid_keep                  Writes of the same LPID, writes to another line,    both      661, 663
                              a failing exclusive store and clean copy-back
                              data leave the entry
excl_monitor_clear            Cancelled immediate writes, a cancelled passing     reduced   680
                              store, an AtomicCompare without a match, a zero
                              write and dirty copy-back data clear an entry
excl_monitor_keep             Copy-back data that is clean, I or without a byte   reduced   681
                              enabled, snoopable exclusive stores, MakeUnique,
                              MakeInvalid, snoop data, a DERR load, set/way
                              maintenance and back-invalidation clear nothing
excl_monitor_ignored          Excl on writes other than WriteNoSnp and on         reduced   682
                              ReadOnce, a malformed write and a write from a
                              node that is not a cluster
excl_monitor_race             Two and three LPIDs racing stores to one line       reduced   683
excl_monitor_reset            A store after reset without a new load              reduced   684
excl_monitor_poison           Poisoned write data of another LPID, with and       reduced   695
                              without DWT, and of a passing exclusive store
                              clear an entry, poisoned data of the own LPID
                              keeps it, and the poison is read back
excl_monitor_no_bytes         Immediate writes with no byte enabled, with and     reduced   696
                              without DWT, and a passing exclusive store with
                              none clear an entry, the own LPID's write keeps
                              it, and the line is unchanged
excl_monitor_retry            A store, a write and a load retried while another   reduced   697
                              request to the line passes, each acting only
                              when re-sent
excl_monitor_two_lines        Two exclusive loads of one LPID to different        reduced   698
                              lines in flight, then a store to each: exactly
                              one passes
wz_owner, wz_slc, wz_none     Write Zero over a dirty owner, a dirty SLC copy     reduced   210 to 212
                              and no copies
stash_once, wu_stash          Stash to a valid cluster, the requester, a          reduced   213, 214
                              non-cluster and a subordinate
ps_clean_shared_persist,      Persist CMO over a dirty owner, a dirty SLC copy    reduced   218, 219
ps_clean_shared_persist_sep   and a line written but not persisted
ps_race_copy_back,            Persist CMO racing a copy-back or a WriteUnique     reduced   220, 221
ps_race_write_unique          of the same line
ps_random                     Random plain writes, combined writes and persist    reduced   222 to 224
                              CMOs on both regions and DDR, with the
                              unpersisted data dropped in mid-traffic
ps_drop_unpersisted           A write to a persistent region that was never       reduced   252
                              persisted is lost at the drop, a DDR line is kept
cw_<write>_<cmo>              One test per combined write-plus-CMO form           reduced   225 to 239
al_<class>                    Each allocation class off and on: allocation, a     reduced   240 to 247
                              hit afterwards and no write down of a dirty way
al_victim_read,               A full SLC set of dirty lines, and one victim       reduced   248, 249
al_victim_copy_back           written down on the next allocation
al_fill_error_read,           An allocating fill answered DERR, then a read hit   both      250, 251
al_fill_error_atomic          of the poisoned line checked against the model                631, 632
cancel_slc_dirty              WriteUniqueFull without snoops over a dirty SLC     both      255, 637
                              copy, its data cancelled: the copy keeps its
                              value and stays dirty, nothing is written down,
                              and the next read hits it
cancel_alloc_write            WriteNoSnpFull allocated by ALLOC.WRITE on a miss,  both      256, 638
                              its data cancelled: the way holds the memory
                              line, and the next read hits it
============================  ==================================================  ========  ========

The excl_monitor tests take one row or rule of section 4.11 of the interface
specification at a time. In each case LPID 26 of cluster 13 loads a line
with ReadNoSnp Excl, the event under test runs, and the WriteNoSnpFull Excl
that follows must answer EXOK when the rule keeps the entry and OK when it
clears it. The expected answer is written in the test from the rule, and
the cluster model also checks it against the reference monitor. The line is
then read back through the slice. Each event is also checked to have taken
the form the case needs, for example the copy-back Resp and byte enables,
the WriteDataCancel, the DWT choice, the SD owner or the back-invalidation
snoop. A write of LPID 26 that carries Excl but is not a WriteNoSnp is sent
both to another line and to the monitored line, and the entry must survive
both. In the races every LPID loads the line before the stores are sent
together, and exactly one store must pass and leave its data in the line.
The cluster model holds one request per line and cluster, so the two stores
of one cluster reach the slice one after the other and only the stores of
different clusters meet in the slice.

In excl_monitor_retry the class-3 reservation is raised to four trackers
above its floor, and class-0 reads held 1,500 cycles at the subordinates
take every tracker that class 0 may use. A class-0 request then gets
RetryAck, and its grant waits for the held reads, while a class-3 request
still finds more than four trackers free and is accepted at once. The test
requires the class-3 request to complete before the retried one is re-sent.
A store retried while another LPID's write passes must fail, a write of
another LPID retried while the store passes must leave it passing, and a
load retried while such a write passes must still set its entry.

In excl_monitor_two_lines LPID 26 sends exclusive ReadNoSnp to two lines in
one cycle, then an exclusive store to the first line and, once it has
completed, one to the second. Interface section 4.11 lets the monitor take
the loads in either order, so exactly one store must pass, and memory must
hold its data and the other line's old data. The requests are raw, because
the reference monitor places loads in CompData order, which need not be the
slice's order, and the model is rebased on memory afterwards. Six pairs are
run.

Every ``ps_``, ``cw_`` and ``al_`` test also has a line on the full build, with seeds
601 to 632 and, for ps_random, 634 to 636. The random lines that draw the persist CMOs and the combined
forms are given in the following table. They run 3,000 requests with
``+STALL_PCT=20``, the SF and image checks, ``+FEATURE_WEIGHT=2`` and
``+PERSIST_WEIGHT=2``.

======================  ========  ========
Test                    Build     Seed
======================  ========  ========
random_hot              reduced   253
random_wide             reduced   254
random_hot              full      639
random_wide             full      640
======================  ========  ========

Two further random lines add ``+EXCL_PCT=20``, so that exclusive loads and
stores of both LPIDs of every cluster meet plain writes, zero writes and
copy-backs: random_wide on the reduced build (seed 664, without the persist
weight) and random_hot on the full build (seed 665).

In ps_random each of 24 clusters owns one line in each persistent region and
one in DDR, so that one request is open per line and the model's order of a
line is its issue order. The subordinates drop every unpersisted line at a
cycle drawn while the requests are issued (``+PMEM_DROP_AT`` fixes it) and
keep the persistent image of that moment. For every Persist or CompPersist
that the slice sent before the drop (the Comp of CleanSharedPersist), the
image must hold the version that the request persisted or a later one. A
persist CMO persists the last version serialized before it reached the
slice, a combined write its own data.

5.1 Set/Way Maintenance Tests
-----------------------------

The maintenance tests find the set and way of a line in the SLC tag array
and write MAINT with GO. A command must clear BUSY within 5,000 cycles with
ERROR clear and OP, SET and WAY still readable, and it must set
IRQ_STATUS.MAINT and ``o_irq`` once. The state that each command must leave
is given in the following table, where a write is a downstream WriteNoSnpFull
of the line with QoS 0xF, ReturnNID the slice and a write-back ReturnTxnID
(0xC0 to 0xC0 + WB_ENTRIES - 1).

=====================  ==========================  ==========================
Command                Clean line                  Dirty line
=====================  ==========================  ==========================
Clean                  No write, line kept         One write, line kept clean
                                                   in its way
Invalidate             No write, line dropped      No write, line dropped,
                                                   memory unchanged
Clean and invalidate   No write, line dropped      One write, line dropped
=====================  ==========================  ==========================

An invalidate of a dirty line loses the dirty data, so the test rebases the
reference model on the memory image. A read from another cluster then
checks the data and must be served by the SLC after a clean and by the
subordinate (DMT) after the other two commands.

For the in-flight case a cluster reads the line with ReadShared and holds
its CompAck for 800 cycles. The command written meanwhile must wait behind
the read, with BUSY set, and finish only after the CompAck. While it waits,
a second GO must set ERROR and change no field, and a W1C of ERROR must
clear ERROR alone. The invalidate is raced against a clean line only,
because dropping dirty data under a cluster's copy would leave that copy
newer than memory. A GO with OP 3, and on the reduced build a GO with SET
equal to the set count, must set ERROR, start nothing and leave the line in
the named way as it was.

In maint_sweep a dirty line is made before each reset and the command is
written halfway through the sweep, and in maint_first_cycle in the first
cycle after reset. BUSY must stay set until the first
receive credit has been issued, no downstream request may follow, the
command must complete exactly once, and a second command and a read must
work afterwards.

In maint_busy_line six clusters keep one request each open to a dirty line
of the SLC (ReadUnique with a store and WriteBackFull, ReadShared with
Evict, and WriteUniqueFull), and their command queues are topped up every
cycle until BUSY clears. A clean-and-invalidate of the line's way is
written 500 cycles into the traffic. BUSY must clear within the bound of
interface section 8, 2,320 cycles for the six clusters on the line, while
requests are still open.

maint_busy_line_victims runs the same traffic and command with WRITE
allocation enabled. Before the busy traffic starts, the other 24 clusters
fill SLC sets 64 to 95 with dirty lines, and from then on each keeps one
WriteUniqueFull open to a fresh line of those sets, so every write makes a
dirty SLC victim. Consecutive lines go to consecutive sets, and therefore to
every tag bank, data bank and DDR subordinate in turn. The clusters use the
four QoS classes in turn, because class 0 alone can hold only 16 of the 28
request trackers of the reduced build. The subordinates answer each write
with one CompDBIDResp, which interface section 4.14 allows. With DBIDResp
and Comp sent apart, every victim takes two rx_rsp flits, so rx_rsp alone
would hold the victims to one per two cycles before any other response.

Each victim then takes one flit on each of rx_req, tx_rsp, rx_rsp, rx_dat,
tx_req and tx_dat, one pass and two data bank commands, so the best rate is
one per cycle. The test checks the same bound, and it also requires at least
one victim write-back per two cycles in the 2,000 cycles after the write
that starts the command, so that the condition is known to have been
reached. The rates measured on the ``make test`` builds of this release are
given in the following table.

=======  ======================  ===============================  =============
Build    Victim write-backs in   Flits on rx_req, tx_rsp,         BUSY clear
         2,000 cycles            rx_rsp, rx_dat, tx_dat
=======  ======================  ===============================  =============
Reduced  1,147                   1,213, 1,259, 1,162, 1,163,      202 cycles
                                 1,154
Full     1,442                   1,462, 1,464, 1,462, 1,462,      238 cycles
                                 1,453
=======  ======================  ===============================  =============

In maint_busy_wb a dirty line is cleaned, and then another is cleaned and
invalidated, while the subordinate holds the Comp of each write-back for 400
cycles after its data. MAINT is polled from the write that starts the
command. Every poll that returns before the Comp reaches rx_rsp must read
BUSY set, at least one of them after the data has left on tx_dat, and
IRQ_STATUS.MAINT must then be clear. BUSY must read clear within 12 cycles
of the Comp, which is the 8 cycles of interface section 8 and one APB read.
The write must be the one write-back that section 5.1 requires, and the
line state and a later read are checked as there.

In maint_pool_full the 24 victim clusters first fill SLC sets 64 to 71
with dirty lines under WRITE allocation. The subordinates then delay each
response by 110 cycles more, so DBIDResp comes 112 to 116 cycles after a
write, and each victim cluster keeps two WriteUniqueFulls open to fresh
lines of those sets. Once the subordinates hold a write-back (ReturnTxnID
0xC0 plus its entry) for every one of the WB_ENTRIES entries, 16 in the
reduced build and 32 in the full build, and before any of their data has
been sent, a clean (first round) or a clean-and-invalidate (second round) of
an idle dirty line is written. The test requires the following:

* The pool stayed full from the write of GO until 40 cycles after it, so the
  command's first pass found no entry.
* BUSY clears within 1,120 cycles of GO, the bound of interface section 8
  with no cluster on the line, and only after the first entry has been
  freed by its data leaving the slice.
* The command's write-back uses the entry of that first release, because
  the waiting command takes the next free entry ahead of the parked
  victims.
* The line reaches the subordinate as exactly one WriteNoSnpFull with QoS
  0xF and the model's data, with no read, and the line state, the
  interrupt and the read afterwards are checked as for the other commands.

In reset_maint_err a clean-and-invalidate waits behind a ReadShared whose
CompAck is held for 4,000 cycles, the error log holds a bad-source record
with OVERFLOW, and random traffic runs when reset is asserted. In the first
cycle after reset MAINT, ERR_STATUS, IRQ_STATUS and IRQ_ENABLE must read
zero, ``o_irq`` must be low and a ReadShared is queued. After the sweep the
dropped command must never set IRQ_STATUS.MAINT or write its line, and a new
command and a new logged error must work.

In reset_release, random traffic runs when ``i_rst_n`` falls, first for four
cycles and then for one, and an APB read of ID starts its setup phase in the
first reset cycle. At every edge from the first one that samples ``i_rst_n``
low until cycle 2, every ``o_*_lcrdv`` and ``o_*_flitv`` and ``o_pready``
must be low. The read must complete in cycle 2 with the ID value. The first
credit on each of rx_req, rx_rsp and rx_dat must come after the sweep ends
and no later than the cycle of section 1.1.

The unit test reset_pipe (``dv/unit/reset``) drives th_reset_pipe alone with
2,000 reset pulses of one to five cycles and a credit drawn at random on each
port in every cycle that the partner is out of reset. The copies must follow
the port two cycles later, the output gate must be open only when
``i_rst_n`` has been high for three edges, and every credit returned after a
release must reach the unit behind the pipe exactly once.

5.2 Register Field Tests
------------------------

Every field of the register specification is shown to act at the ports by
the tests in the following table. A writable field is written and the
change it makes is checked, a read-only field is seen to change or to match
the build, and a W1C or enable bit is seen set, masked and cleared.

=========================  ===================  =============================================
Register                   Fields               Tests
=========================  ===================  =============================================
ID                         SLICE, DEVICE        smoke, reg_fields_effect (value, refused
                                                write)
BUILD                      TRACKERS, SLC_SETS   reg_fields_effect (value of each build,
                                                refused write)
CTRL                       DCT_EN               rs_owner_no_dct, flow_rs_no_dct_dirty
CTRL                       DMT_EN               flow_rs_memory, err_resp_pass
CTRL                       DWT_EN               flow_wuf_no_dwt, flow_wns_full_no_dwt,
                                                err_write_cancel
ALLOC                      READ to CMO          al_read, al_read_once, al_write,
                                                al_copy_back, al_write_evict, al_atomic,
                                                al_stash, al_cmo
PART_MASK0 to 3            WAYS                 err_partition
QOS_RESERVE                CLASS0 to 3          reg_qos_reserve
RETRY_AGE                  LIMIT                reg_retry_age
DDR_INTERLEAVE             SHIFT                reg_ddr_interleave, reg_map_change
PMEM0, PMEM1 BASE, LIMIT   ADDR_LO, ADDR_HI     reg_pmem_windows, reg_pmem_persist,
                                                reg_map_change
MAINT                      OP, GO, SET, WAY     maint_clean, maint_invalidate,
                                                maint_clean_invalidate, maint_sweep
MAINT                      BUSY                 maint_clean (read in flight), maint_sweep,
                                                maint_busy_line, reset_maint_err
MAINT                      ERROR                maint_clean (OP 3, SET out of range, GO
                                                while BUSY, W1C)
ERR_STATUS                 VALID, OVERFLOW      reg_fields_effect, err_stuck_tag
ERR_STATUS                 CODE, SOURCE         err_flip, err_sub_resp, err_stuck_tag,
                                                err_write_cancel, err_dbuf_parity,
                                                err_data_timeout
ERR_ADDR_LO, ERR_ADDR_HI   ADDR_LO, ADDR_HI     Every error test, reg_fields_effect (a line
                                                above bit 31)
ERR_SRC_NODE               NODE                 err_sub_resp, err_write_cancel,
                                                err_persist_resp, reg_fields_effect
CE_COUNT, UE_COUNT         COUNT                err_flip, reg_fields_effect (write,
                                                saturation)
IRQ_ENABLE, IRQ_STATUS     CE, UE, OTHER,       reg_fields_effect (each set, masked by its
                           MAINT                enable, cleared), err_flip, maint_clean
PERF0 to PERF7             COUNT                reg_fields_effect, mt_slc_counts,
                                                reg_perf_dwt
=========================  ===================  =============================================

reg_fields_effect compares PERF0, 1, 4, 6 and 7 with the request flits
accepted, the RetryAcks, the snoops and the downstream reads and writes
counted at the ports over each step (a DMT read miss, a DCT read, a write
through the slice, an SLC hit, one SF set filled past its ways, and
saturation), and
PERF2, 3 and 5 with the hits, misses and victims that the step fixes. It
also writes every counter near 2\ :sup:`32` and checks the wrap. The APB
rules of the register specification are checked in the same test: a
failed access to an unlisted or misaligned address returns zero, a write
to a register of RO fields is refused, unstrobed bytes keep their value and
reserved bits read zero.

In reg_qos_reserve one class is written the pool less the floors of the
other three and the other fields zero, so the shared part is empty. A burst
of the next class, four requests over its floor, held 1,500 cycles at the
subordinate, must then see exactly four RetryAcks. The same burst with the
reset values fits in the shared part and must see none. Because the zero
fields are raised to their floors, the count also shows the floor. The
class-3 burst of the full build holds 36 requests, so four clusters send two.

In reg_retry_age the pool is filled at the floors (QOS_RESERVE zero), with
class 2 over the shared part on lines that finish first. A class-0 request
is retried and a class-1 request 300 cycles later. With the limit at 4,095
the class-1 retry must be granted first, and with the limit at 100 the
older class-0 retry.

The memory-map tests write ALLOC to zero, so that every read and write of a
line reaches a subordinate, and change the map only while the slice is idle.
The testbench copies each accepted APB write of DDR_INTERLEAVE and the PMEM
windows to the subordinate model, which stops the test when a request
reaches a node that does not own its line. Each step also counts the
requests of its line at every node and expects all of them at the node that
the test names. In reg_ddr_interleave line k of each SHIFT value holds k in
bits [2s+2:2s] and other values in the bits above and below, so its read,
its write-back (ReadUnique, store and WriteBackFull) and its WriteNoSnpFull
must reach node 48 + k, and a second read must return the written line.

reg_pmem_persist places region 0 and region 1 at new line addresses with
SHIFT at 2. Each persist CMO is sent with and without a dirty owner, and
each combined form (WriteNoSnpFullCleanShPerSep and
WriteBackFullCleanShPerSep) once, to a line of each region, to a line of the
old region 0 and to another DDR line. The responses to R must follow sections
4.4 and 4.9 of the interface specification, one CleanSharedPersistSep must
reach the line's node after any write of dirty data, and the Comp of
CleanSharedPersist, or the Persist or CompPersist of the other forms, must
leave the slice after the subordinate's Persist or CompPersist has arrived.

reg_map_change moves one line from DDR into region 0, back to DDR with SHIFT
at 3, into region 1 and into region 0 inside region 1. The request after a
move is sent as soon as the APB write has finished. A line left dirty in the
SLC and then moved must be written to its new node by a set/way clean. The
specification does not define a change with requests in flight, so no test
makes one. Every memory-map test reads each line it touched again under the
reset values at its end.

6. Acceptance Run
=================

The acceptance run is 200,000 random requests on the hot set and 200,000 on
the wide set on the full build, on fixed seeds, with every check of section 2
on. The wide set is also run at 200,000 requests on the reduced build.
``make acceptance`` builds both variants under ``build/accept`` and splits
each set and build into four shards of 50,000 requests, which run side by
side (``ACCEPT_JOBS``, four by default). The shards are given in the
following table.

===========  ========  ======================  ========
Test         Build     Seeds                   Requests
===========  ========  ======================  ========
random_hot   full      16, 116, 216, 316       50,000
random_wide  full      817, 917, 1017, 1117    50,000
random_wide  reduced   17, 117, 217, 317       50,000
===========  ========  ======================  ========

Every shard runs with the plusargs below, so that every request opcode of
table 2.2 of the interface specification that a cluster may send (all but
ReadNoSnpSep) is drawn. The feature weight adds the atomics, the zero writes
and WriteUniqueFullStash, the persist weight adds the persist CMOs and the
fifteen combined forms, and ``+EXCL_PCT`` gives Excl to that share of the
CleanUnique, MakeReadUnique, ReadNoSnp and WriteNoSnp requests, each with
one of the two LPIDs of its cluster. The sequence checker runs with no flow
reported only.

.. code-block:: sh

   +verilator+rand+reset+2 +STALL_PCT=20 +WATCHDOG=5000000 +SF_CHECK \
   +SF_RANDOM_CHECK +IMAGE_CHECK +FEATURE_WEIGHT=1 +PERSIST_WEIGHT=1 \
   +EXCL_PCT=20 +REQUESTS=50000

Each log ends with the requests sent per opcode (``cluster requests by
opcode``). WriteBackPtl, WriteCleanFullCleanSh and WriteCleanFullCleanShPerSep
need a dirty line, which is seldom held on the wide set, so they are sent only
a few times per wide-set shard. A single wide-set shard can therefore miss one
of them, and the opcode rule holds for each set and build over its four
shards, not for every shard.

The target prints one row per shard with its requests, reads checked,
transactions sequence-checked, cycles and wall time. It then prints one row
per set and build with the number of shards that passed and the counts
summed over them, and it fails unless every shard printed ``PASS``. Each
shard writes its log as ``<test>-<build>-<seed>.log`` in ``build/accept``,
and ``make acceptance-report`` prints both tables again from these logs. The
README's measured results give the figures of the last run. Earlier
acceptance runs, all on earlier RTL, are given in the following table. The
runs of 100,000 requests drew no feature, persist or exclusive requests.

==========================  ===========  =======  ================================================
Testbench                   Test         Seed     Result
==========================  ===========  =======  ================================================
Before the model fixes      random_hot   16       FAIL at cycle 216,862: a read of line 0x408000
                                                  matched no version (the cluster model had
                                                  answered a stash snoop with its copy-back data)
Before the model fixes      random_wide  17       FAIL at cycle 29,789: a read after a MakeInvalid
                                                  matched no version (the model had taken the
                                                  home version from snoop data that a
                                                  WriteUniquePtl had already merged)
With the model fixes        random_hot   16       FAIL: 100,004 requests in 1,431,771 cycles,
                                                  46,102 reads checked, SF and final image
                                                  clean, 1,488 sequence errors, all
                                                  CleanUnique, CleanShared and CleanInvalid
                                                  sending Comp before the data written down
With the model fixes        random_wide  17       FAIL: 100,552 requests, 58,531 reads checked,
                                                  SF and final image clean, 171 sequence errors,
                                                  all CleanUnique, CleanShared and CleanInvalid
                                                  sending Comp before the data written down
With the Comp fix           random_wide  17       PASS: 100,555 requests in 297,567 cycles,
                                                  58,282 reads checked, 191,022 transactions
                                                  checked with no sequence error, SF and final
                                                  image clean
With the Comp fix           random_hot   16       PASS: 100,004 requests in 1,443,350 cycles,
                                                  46,394 reads checked, 199,765 transactions
                                                  checked with no sequence error, SF (722
                                                  checks) and final image clean
Before the th_mem, retry    random_hot   16       PASS: 100,004 requests in 1,515,841 cycles,
store and maintenance                             46,133 reads checked, 199,818 transactions
changes                                           checked with no sequence error, SF (758
                                                  checks) and final image clean
As above                    random_wide  17       PASS: 100,553 requests in 299,575 cycles,
                                                  58,180 reads checked, 191,772 transactions
                                                  checked with no sequence error, SF (149
                                                  checks) and final image clean
Reduced build, 20,000       random_wide  117      PASS: 20,553 requests, 6,728 reads checked,
requests, feature and                             40,787 transactions checked
persist weights 2 (seed     random_wide  217      PASS: 20,552 requests, 8,778 reads checked,
117) or 1, SF at random                           40,772 transactions checked
cycles, no exclusives,      random_wide  317      PASS: 20,554 requests, 8,759 reads checked,
checker before the                                40,771 transactions checked
settling by DBID            random_hot   116      FAIL: 20,004 requests, 5,292 reads checked,
                                                  SF and image clean, one sequence error, the
                                                  zero-write misfile of random_hot seed 405
==========================  ===========  =======  ================================================

The rows marked "with the Comp fix" ran on the RTL in which a slice-issued
write first counted as accepted only once its data flit had left, so the Comp
of a CMO with dirty data written down no longer overtakes the data. That RTL
had no persist CMOs, combined writes, allocating reads and writes or set/way
maintenance. The hot-set run took 4,918 s on the full build. The two rows
before the th_mem, retry store and maintenance changes ran on binaries built
by ``dv/run_tests.sh --build-top`` under ``build/accept``, with the command
lines that ``make acceptance`` ran then. The hot-set run took 4,988 s on the full build and the wide-set run
786 s on the reduced build, both on a shared machine.

7. Performance Report
=====================

``make perf`` builds the full testbench and runs the workloads of section 9.3
of the interface specification, listed with their seeds in
``dv/tests/cases/perf_tests.txt``, two at a time. It then prints one table
row per figure with its target, the measured value and the result. Each
workload names its rows when it starts and prints its figures only at the
end. A run that did not print ``PASS`` shows every one of its rows as
failed, and a run that never started shows as not run, so a number in the
table always comes from a run that passed every check. ``make perf-report``
prints the table again from the logs in ``build/perf``.

Lines per cycle are counted at the requesters, which is what the 50/50
target is about. A line is a read data flit that a cluster receives (from
the slice, from a subordinate by DMT or Sep, or from a peer by DCT) or a write
data flit that a cluster sends (to the slice, or to a subordinate by DWT),
over a window of 20,000 cycles after a warm-up of 2,000. The count of
section 9.2 at the slice ports, which DMT and DWT data bypass, is printed
beside it. On the SLC-resident hot set the two counts agree, because every
read hits the SLC and every write goes into its dirty SLC copy. A retry wait
runs from the first RetryAck of a request on tx_rsp to its re-send with
AllowRetry clear on rx_req, which the slice always accepts. A class that was
never retried is reported as not shown rather than as a wait of zero.

Every workload also reports, for each QoS class that it draws, the granted
retries whose re-send has not arrived. The count rises with each PCrdGrant
on tx_rsp and falls with each re-sent request on rx_req, and it is sampled in
every cycle of the window for its mean and largest value. Each re-send is
paired with the oldest open grant of its cluster and class, because a cluster
re-sends in the order of its grants and the mesh keeps each source's order.
The mean wait from grant to re-send is split at the cluster's mesh ports into
the response transit, the time in the cluster and the time in the request
mesh, and the new requests that reached rx_req while the re-send was in the
request mesh are counted beside it. These rows read only the slice ports and
the testbench's own mesh ports. The count starts when the grant leaves on
tx_rsp, so it leaves out the cycles in which the slice holds the tracker
before the flit is sent.

The workloads follow section 9.3, with the points given in the following
table.

==================  ===========================================================
Workload            As run
==================  ===========================================================
perf_mix            Hot set warmed with ReadUnique, a store and WriteBackFull
                    per line, so every line is dirty in the SLC. The mix is
                    then ReadOnce (ExpCompAck 0) and WriteUniqueFull (Order 0,
                    ExpCompAck 0), QoS class 0
perf_mem_bound      The same mix over 2^24 lines from line 0
perf_mix_spill      The same mix over 65,536 lines from 0x30000000, twice the
                    SLC, with READ_ONCE and WRITE allocation set in ALLOC.
                    The SLC is first filled with the lower half of the set by
                    one WriteUniqueFull per line in line order, so every way
                    is dirty. Misses then allocate, and their victims and
                    reads reach the subordinates
perf_retry_wide     The wide-set mix, atomics included (the four kinds drawn
                    alike, each with one of its eight operations)
perf_retry_hot      The wide-set mix over the 16,384 hot lines, started cold.
                    Warmed as for perf_mix (``+HOT_WARM``), the set is served
                    by the SLC, trackers are held about 20 cycles and the pool
                    never runs out (seed 63 on earlier RTL: no RetryAck, 17.9 trackers busy),
                    so no retry would be measured
perf_retry_convoy   Each cluster keeps one request to line 0x20000000 open
                    and fills its other slots from the wide-set mix. A
                    cluster whose copy already serves the drawn request
                    sends nothing for the line until it loses its copy
perf_mem_hit        Clusters 24 to 31 read 512 SLC-resident lines while 0 to
                    23 run the memory-bound mix
perf_copy_back      ReadUnique and a store over four times the SLC, so that
                    cluster evictions write back and evict dirty SLC lines
perf_retry_top      The wide-set mix, in which every cluster keeps two
                    class-3 requests open and draws the rest from classes 0
                    to 2 with weights 40, 30 and 20. 64 class-3 requests then
                    compete for the 32 trackers of their reservation while
                    the other classes fill the shared ones, so class-3
                    requests are retried
==================  ===========================================================

Every run uses the subordinate latency of section 9.2 for reads and writes
(``+SUB_WRITE_LATENCY``), 32 clusters with at most 8 requests open and one per
line, and no credit stalls. DWT is left enabled in every run. The mesh model
delivers every flit 2 to 4 cycles after it is sent, as section 9.2 requires.

Every workload was run once on this release's RTL, two at a time, on one
full-build binary compiled at the default -O1 with every sequence check on,
and every run passed. The binary was built with
``BUILD_DIR=build/perf dv/run_tests.sh --build-top full``, and each workload
was run with the plusargs of ``perf_tests.txt``, for example
``build/perf/top_full/sim +verilator+rand+reset+2 +verilator+seed+62
+TEST=perf_mem_bound +WATCHDOG=2000000 +SUB_WRITE_LATENCY``. The figures are
given in the following table.

==================  ====  ================================  =================  ==========  ==========
Workload            Seed  Figure                            Target             Measured    Result
==================  ====  ================================  =================  ==========  ==========
perf_mix            61    50/50 mix, lines per cycle        at least 0.85      0.870       met
perf_retry_hot      63    Longest retry wait, classes 0     1,500 and 200      475, 249,   met for
                          to 2 and class 3                  cycles             230, none   0 to 2
perf_retry_wide     64    Longest retry wait, classes 0     1,500 and 200      554, 274,   met for
                          to 2 and class 3                  cycles             221, none   0 to 2
perf_retry_convoy   65    Longest retry wait, classes 0     1,500 and 200      527, 442,   met for
                          to 2 and class 3                  cycles             208, none   0 to 2
perf_retry_top      68    Longest retry wait, classes 0     1,500 and 200      170, 154,   met
                          to 2 and class 3                  cycles             150, 139
perf_mem_hit        66    SLC hit not retried, longest      at most 160        31 (24      met
                                                            cycles             hits)
perf_mem_bound      62    50/50 mix, lines per cycle        none (bound 0.71)  0.296       none
perf_copy_back      67    Copy-back data flits per cycle    none               0.269       none
perf_mix_spill      69    50/50 mix, lines per cycle        at least 0.85      0.708       missed
==================  ====  ================================  =================  ==========  ==========

Class-3 requests were retried only in perf_retry_top, where 461 of them
waited at most 139 cycles, inside the 200-cycle target. That workload keeps
two class-3 requests open per cluster, beyond the one of interface section
9.3, so that 64 of them compete for the 32 reserved trackers. With one per
cluster every class-3 request fits in the reservation and is retried only in
the rare cases of interface section 7.3. The hot set, the wide set and the
convoy retried no class-3 request. The retries per class (0 to 2) were
1,935, 1,486 and 1,053 on the hot set, 2,808, 2,139 and 1,616 on the wide
set, 2,922, 2,257 and 1,724 in the convoy and 765, 532 and 341 in
perf_retry_top. Classes 0 to 2 can hold at most 80 trackers (96 on previous
RTL), so the hot and wide sets are retried more often and carry fewer lines
at the requesters. The hot set carried 0.505 lines per cycle with 4,474
RetryAcks and the wide set 0.362 with 6,563, against 0.724 with 1,689 and
0.690 with 2,115 on previous RTL. In perf_mem_hit only 24 hits of the
reading clusters were not retried, and the 1,910 retried hits waited up to
695 cycles, for the reason given below for perf_mem_bound.

The 50/50 mix on the hot set is limited by the rate at which the main
pipeline launches requests, not by trackers, retries, memory or link
credits. In the run of ``perf_mix`` (seed 61) requests wait in the mesh for
an rx_req credit in every cycle of the window, no RetryAck is sent in the
window, 19.3 of 128 trackers are busy on average and no downstream entry is
used. P0 launches 0.870 requests per cycle, against 0.971 on earlier RTL.
The ingress stage is held in 12.7% of cycles by a pass to the same set in
flight (0.5% on earlier RTL), 0.1% by the SLC data queue and never by a full
tag write buffer, and replays launch 0.001 times per cycle.

The memory-bound mix stays far below its Little's-law bound because every
new request is retried once. In the run of ``perf_mem_bound`` (seed 62)
0.296 RetryAck and 0.296 accepted requests were counted per cycle, so 1.00
retries per accepted request (6,628 retries over 6,715 requests in the whole
run), with 35.4 of 128 trackers busy on average (53 at most) and 31.9 of 64
downstream entries (51 at most). The worst request took 1,094 cycles. A new
request is retried only while its class room or the free trackers are four
or fewer. Every request of the mix is of class 0, which may hold 64
trackers (its reservation of 8 and the shared 56). The grant rows show
24.2 class-0 grants awaiting their re-send on average (44 at most), so with
the 35.4 busy trackers the class held 59.6 of its 64 and stayed at its
four-tracker margin. A re-send reached rx_req 81.9 cycles after its grant on
average. Of these, 3.0 cycles were the response transit, 1.0 the cluster
and 77.8 the request mesh, while 23.6 new requests reached rx_req ahead of
it. The request link carried 0.591 flits per cycle, half of them new
requests that were retried, a request waited for an rx_req credit in every
cycle of the window, and the receive buffer head was held in 40.9% of
cycles. Each new request needs a RetryAck in the response register that the
grants also use, and a tracker response waited for tx_rsp in 14.7% of
cycles. perf_mem_hit shows the same pattern, with 31.4 class-0 grants
awaiting their re-send and 100.6 cycles from grant to re-send.

The spill mix (``perf_mix_spill``, seed 69) reached 0.708 lines per cycle
against the 0.85 target, with no RetryAck. It is limited by the downstream
table, with 62.9 of 64 entries busy on average, the downstream command held
in 38.6% of cycles and 39.1 of 128 trackers busy. Half of the passes hit the
SLC (49.8% of 14,146), 3,594 lines were read from memory and 7,180 written
to it in the window, and the worst request took 591 cycles.

8. Not Yet Covered
==================

The following are not covered by a test yet:

* A change of DDR_INTERLEAVE or a persistent-memory window while requests
  to the lines it moves are open. The specification does not define it.
* Two errors reported in one cycle, and a W1C of VALID in the cycle of a new
  error.
* Class-3 retries in the workloads of section 9.3 themselves. With at most
  one class-3 request per cluster, every class-3 request fits in the
  32-tracker class-3 reservation, so the 200-cycle target rests on
  perf_retry_top, c3_mix_start and c3_grant_run, which keep two class-3
  requests open in every cluster.
* Write Zero, atomics and WriteUniqueFullStash meet the sequence checker
  only in the feature tests and in the random lines that draw them.
* No test shows the reference model's read-data check, the single-writer
  assertion or the final image check failing on a fault. The top-level
  mutant rows are killed by the sequence checker, the SF check, the drain
  bound and directed checks (section 9.3), and the sequence checker alone
  has fault traces of its own (section 3.5).
* Review finding C9, a pass that decides at P2 to park on trackers while
  every busy tracker frees before its P3, which the RTL's P3 re-check
  handles (microarchitecture section 2.4). A pass parks at P2 only one cycle
  behind a take, whose victim tracker is still busy at its P3, or while
  every tracker is busy or the list holds a pass, and no sequence at the
  ports has been found that frees every busy tracker within that cycle.
* A cancel that a subordinate starts on its own. The interface specification
  gives a subordinate no such message, so the model has none. The cancel
  that a subordinate reports in its Comp is covered by flow_dwt_cancel_* and
  flow_wns_dwt_cancel_*.

9. Mutants
==========

The mutant table ``dv/mutants/mutants.tsv`` holds one-line RTL faults, each
with its old text, new text and the test that must catch it. Every row is a
deliberate test bug, applied only to a copy of the RTL under ``build/``.
``dv/mutants/draw.sh`` drew 30 lines with shuf on seed 1297, half in control
logic, in proportion to each unit's candidate lines, and picked each fault
from a fixed list of operators. Later draws only add rows: seed 3119 added
m31 and m32, seed 4721 the control rows m33 to m35, and seeds 5303 and 5309
the control rows m36 and m37, each after rows had been dropped. No row was
redrawn, and no row's fault was changed.

A row leaves the live set only when its line is gone or it does not build,
and it then stays in the table as a dropped record. The rows dropped so far
are listed in the following table. m07 and m17 had been deleted from the
table when their lines went, and both are back as dropped records.

=====  ===========  ==========================================  ==============
Row    Unit         Line                                        Before the drop
=====  ===========  ==========================================  ==============
m05    th_ingress   accepted-request counter                    killed
m06    th_ingress   per-cluster granted flags of the retry      killed
                    store
m07    th_mem       valid of the subordinate data error event   never run
m08    th_regs      first-error source pick                     killed
m09    th_slc       data error queue push                       killed
m17    th_dbuf      byte merge of a line buffer lane            killed
m36    th_tracker   SLC miss counter                            never run
=====  ===========  ==========================================  ==============

m07 and m36 were dropped before they were run, while the logic they break
is still in the design, so each fault comes back as an extra row on the line
that now does its job. m38 forces the valid of th_mem's data error event to
0, as m07 forced the valid of the error event to 0 in the subordinate data
error branch, before th_mem reported its errors on three lanes. m39 drops the negation of the SLC
miss counter, as m36 did before the counters were redefined on the pass's
own SLC hit. The table therefore holds 32 live rows, 17 of them in control
logic.

Each row names the test that kills it. A unit row names its unit test. A
row of a unit without a testbench of its own first named ``smoke``, and a
row that ``smoke`` did not kill now names the test that does (m11, m13,
m14, m15, m29, m30, m32, m35 and m37). The fault itself was never changed.
On the day the RTL was formatted with Verible, every live row was moved to
its line in the formatted files, with the old and new text as the files
now hold them (m28 and m29 changed in whitespace only).

9.1 Runs
--------

``dv/mutants/run.sh`` copies ``rtl/``, ``dv/`` and the table into the build
folder and runs every named test unmutated first, with one build per unit
test and one per top-level variant. It then applies each row to its own
copy, builds it and runs the row's test on its listed seeds. A row is
killed when the test fails on a checker, an assertion or the testbench's
cycle watchdog. A build error or a wall-clock time-out (ten times the
unmutated run, at least 60 s) is no kill. An equivalent row is scored by its
proof through ``dv/mutants/prove.sh``, and a waived row is only looked up,
so that a waived row whose line went is still reported.

A row is found by its old text, whitespace aside, and its line number is
only a record. The text must occur once in its file, or else the
``anchor`` column holds a unique line above it and the first match below
the anchor is taken (m15 and m29). A line that left its file is taken from
the one other RTL file that holds it. A row whose text is found nowhere, or
in more than one file, is reported as line gone. ``run.sh --check`` lists
every row that has moved or is gone without building anything, and
``run.sh --repoint`` also writes the new file and line numbers into the
table, so the table can follow a merge that splits or moves RTL files.

Where ``memjob`` is installed, slice builds are queued through it at 10 GB
each and unit builds at 2 GB, and elsewhere they start at once. At most
three rows run at once (``JOBS``), and one on a machine of three cores or
fewer. Rows of top-level tests
start first, because their builds are the long ones, and the rows of the
reduced build come before those of the full build. The run prints one
line per row and the counts, and fails on a row that is not killed, proved
or waived, on a live row with no result, on a failing unmutated test, or
when more than two rows of the table are waived.

In ``make ci`` the rows run beside the coverage stage and take its runs as
the unmutated ones, so neither build variant is built a second time.
``run.sh --rows`` builds and runs every row with the coverage stage's flags
(``COVERAGE=1``, ``TOP_OPT=-O1``) and no unmutated build. Each slice row
waits until the coverage stage has built its variant (``AFTER_BUILDS``, at
most 45 minutes), and the unit rows and proofs run first. A one-line fault
changes only a few of the slice testbench's generated C++ files (two of 187
for m35 on the reduced build), so the others come from the compiler cache.
Slice builds are compiled without Verilator's output groups for this
reason, because a group joins many files and recompiles whole when one of
them changes.
Without an unmutated time, a row's run is limited to 1,200 s, as in
``dv/run_tests.sh``. ``run.sh --score build/test`` then reads the coverage
stage's ``times.txt`` and scores every row. A row counts only when each
listed seed of its test passed there on the same RTL and testbenches, and
the scoring fails when ``rtl/`` or ``dv/`` differs from the copy that the
rows were run on. The targets are given in the following table.

=======================  ====================================================
Target                   Rows
=======================  ====================================================
``make mutants``         Every live row of the table, with its own
                         unmutated runs
``make mutants-rows``    Every live row, built as for coverage and not yet
                         scored (in ``make ci``)
``make mutants-score``   The rows of ``make mutants-rows`` scored against
                         the coverage stage's runs (in ``make ci``)
``make mutants-prove``   The proofs of the equivalent rows alone
``make mutants-check``   Rows that moved or are gone, with no build
=======================  ====================================================

9.2 Equivalent and waived rows
------------------------------

A surviving row is closed by a test that kills it, by an equivalence proof,
or by a waiver with its reason, and at most two rows may be waived.
``prove.sh`` copies ``rtl/`` into ``gold/`` and ``gate/``, applies the row to
``gate/`` and runs the row's Yosys script. The scripts call the Yosys
equivalence passes (``equiv_make``, ``equiv_simple``, ``equiv_induct``)
directly, because eqy stopped in its partition step on th_mem and
th_tracker. Every register is matched by name except those named in the
table below, whose values ``equiv_simple`` traces back to matched signals,
so a passing ``equiv_status`` holds from reset on, not only to a depth. A
purely combinational unit is compared by a miter and Yosys's ``sat`` pass.
A proof that does not elaborate, fails or ends undecided fails its row,
because Yosys exits with an error, ``equiv_status -assert`` stops on any
unproven cell and ``sat -verify`` stops on a counterexample. On the shared
machine ``make mutants-prove`` took 49 s (m03), 10 s (m12), 67 s (m18),
52 s (m22) and 45 s (m28) as printed by ``prove.sh``, and no proof used
more than 0.32 GB as measured with ``/usr/bin/time``, so ``make mutants``
and ``make ci`` run them. The proofs are given in the following table.

=====  ====================  ===============================================
Row    Proof                 Scope and assumptions
=====  ====================  ===============================================
m03    ``m03.ys``            th_tracker and th_hazard joined as in th_home
                             (``m18_pair.sv``) at NUM_TRACKERS=8,
                             INTERNAL_TRACKERS=2, WB_ENTRIES=2, SF_SETS=8,
                             SLC_SETS=4, with th_hazard's P3 victim valid
                             flag unmatched
m12    ``m12.ys``            th_trk_decide at SF_SETS=8, SLC_SETS=4, once
                             with i_hz_own clear and once with i_hz_match
                             clear, together with the th_hazard proof of
                             section 11
m18    ``m18.ys``            th_tracker and th_hazard joined as in th_home
                             (``m18_pair.sv``) at NUM_TRACKERS=8,
                             INTERNAL_TRACKERS=2, WB_ENTRIES=2, SF_SETS=8,
                             SLC_SETS=4, with th_hazard's P2 own flag and
                             th_tracker's P3 copy of it unmatched
m22    ``m22.ys``            th_mem at NUM_TRACKERS=8, WB_ENTRIES=2, for
                             responses whose opcode the interface lets a
                             subordinate or requester send (interface
                             section 2.3). The wrapper ``m22_legal.sv``
                             drops any other response in both copies, and
                             the decoded response bits and the early
                             receipt flag are unmatched
m28    ``m28.ys``            th_tracker at NUM_TRACKERS=8,
                             INTERNAL_TRACKERS=2, WB_ENTRIES=2, SF_SETS=8,
                             SLC_SETS=4
=====  ====================  ===============================================

m12 changes the tracker's decision only when th_hazard asserts
``o_p2_match`` and ``o_p2_own`` together. The th_hazard proof of section 11
(property ``p_owner``, PDR at two trackers and one write-back entry with the
maintenance input driven) shows that both outputs equal those of the
harness's reference queue whenever a pass is in P2, and the reference sets
at most one of them, because a pass is either the head of its line's queue
or behind it (one branch of one if statement). ``m12.ys`` then proves
th_trk_decide unchanged for every input but that pair. With the input
constraint removed, the same miter fails, so the constrained proof is not
vacuous (run by hand with Yosys). The proof is therefore in two parts, each done by a tool, and
it holds at the proof's sizes and under the th_hazard harness's input rules
(microarchitecture sections 2.2, 2.3 and 2.6). That th_trk_decide's output
is used only while a pass is in P2 is read from th_tracker and not proved.
m22 holds only for the responses that the interface allows. A subordinate
that sends another opcode is outside the specification, and no test sends
one.

m18 sets th_hazard's P2 own flag during reset, so the flag differs until
the first clock edge after reset, while no pass is in P2. The flag goes only
to th_tracker, which reads it beside the P2 match flag, also cleared by
reset, and copies it to P3, where it is used only with a valid pass. The
wrapper ``m18_pair.sv`` joins th_tracker and th_hazard as th_home does and
brings out every port that leaves the pair there, together with
th_tracker's outputs to th_hazard. The flag, the P3 copy and the wires that
carry the flag are left unmatched (``m18_unmatched.txt``),
and ``m18.ys`` proves the pair unchanged with every other register and
every output matched. The same script fails when the flag's value outside
reset is changed as well, so the unmatched signals do not hide a
difference (run by hand with Yosys). m18 was waived until this proof was
written.

m03 sets th_hazard's P3 victim valid flag during reset, so on the first
cycle after reset ``o_p3_victim_waits`` follows ``i_p3_wb_valid`` and
``i_p3_wb_on_victim`` instead of staying low. A proof on th_hazard alone
fails, because free inputs can assert both in that cycle. In th_home they
come from th_tracker, whose P3 is empty after reset, and th_tracker is the
only consumer of ``o_p3_victim_waits``. ``m03.ys`` therefore proves the row
on the same pair as m18, with only the flag unmatched
(``m03_unmatched.txt``). When the flag is also set outside reset, the same
script leaves the wire that carries ``o_p3_victim_waits`` unproven and
fails, so the unmatched flag does not hide a difference (run by hand with
Yosys).

One row is waived. m04 makes an atomic result wait for line buffer port 2
while SLC read data goes to the write-back pool, which does not use that
port. th_atomic holds the result until it is granted, so the data and their
order are unchanged and only the cycle of the write moves. No equivalence
proof applies, because the cycle does change, and no test can observe it
at the ports, because the specification gives no latency for an atomic.
The waiver was not proved by a tool, and the row is not run.

9.3 Results
-----------

The whole table was last scored by ``make ci`` in ``.ci/run`` on this RTL,
against the unmutated runs of its coverage stage, while m18 was still
waived. m37 and m39 were then run again alone by ``dv/mutants/run.sh m37
m39``, with their own unmutated runs and slice builds at -O0, and the five
proofs by ``make mutants-prove``. Each check in the following table is the
one that failed in the last run of its row.

=====  ===========  ====================  ===========  ==============================================
Row    Unit         Test                  Result       Check that failed, or note
=====  ===========  ====================  ===========  ==============================================
m01    th_atomic    atomic                killed       Assertion a_operand_before_alu in th_atomic
m02    th_hazard    tb_th_hazard          killed       Two wakes not reported together (tb_th_hazard)
m03    th_hazard    (proof)               proved       Yosys, m03.ys, with th_tracker
m04    th_home      smoke                 waived       Not run, see section 9.2
m10    th_snoop     snoop                 killed       Snoop completion differs from the model
m11    th_tracker   wb_race               killed       Traffic not finished within 5,000 cycles
m12    th_tracker   (proof)               proved       Yosys, m12.ys, and the th_hazard proof
m13    th_tracker   mt_tag_scrub_miss     killed       Flipped tag bit not scrubbed
m14    th_tracker   random_hot            killed       No legal sequence for a ReadOnce (Sep)
m15    th_tracker   mt_zero_clean_slc     killed       SLC still holds the line after WriteUniqueZero
m16    th_atomic    atomic                killed       Assertion a_outstanding_bound in th_atomic
m18    th_hazard    (proof)               proved       Yosys, m18.ys, with th_tracker
m19    th_ingress   tb_th_ingress         killed       Good request sent to the error responder
m20    th_ingress   tb_th_ingress         killed       PCrdGrant class differs from the model
m21    th_mem       mem                   killed       Assertion a_rsp_expected in th_mem
m22    th_mem       (proof)               proved       Yosys, m22.ys, legal responses
m23    th_regs      regs                  killed       PMEM0_BASE_HI read-back
m24    th_regs      regs                  killed       ERR_ADDR_HI read-back
m25    th_sf        tb_th_sf              killed       SF error event differs from the model
m26    th_slc       tb_th_slc             killed       Assertion in th_slc_data
m27    th_snoop     snoop                 killed       Snoop completion differs from the model
m28    th_tracker   (proof)               proved       Yosys, m28.ys
m29    th_tracker   flow_bi_dct           killed       SF superset check
m30    th_tracker   mt_no_snp_sf          killed       SF lists none after WriteNoSnpFull
m31    th_tracker   smoke                 killed       Assertion in th_trk_pick
m32    th_tracker   rs_sharers_slc_dirty  killed       Traffic not finished (drain check)
m33    th_hazard    hazard                killed       Unexpected wake (tb_th_hazard)
m34    th_ingress   ingress               killed       Retry counter differs from the model
m35    th_tracker   at_ops                killed       Assertion in th_rr_arb
m37    th_tracker   mt_wb_park            killed       16 requests open after 20,000 cycles
m38    th_mem       mem                   killed       Error events due and never seen
m39    th_tracker   mt_slc_counts         killed       PERF3 not moved by a ReadShared miss
=====  ===========  ====================  ===========  ==============================================

Of the 32 live rows, 26 are killed, 5 are proved equivalent and 1 is
waived. No row survived, none failed to build and no line is gone.

m37 was failed earlier by model_wb_victim only through the random initial
state of the park reasons, which are not reset, so that kill did not count.
The row names ``mt_wb_park``, whose first list line starts every unreset
register at zero, which reads as PARK_TRACKER, so the write-back list can
look busy only after a victim of the test has really parked on it. The test
fills the 16-entry write-back pool of the reduced build with dirty SLC
victims while the subordinates hold back DBIDResp, checks that a victim
parked on the list and that the list is empty once all is written, and then
evicts one more dirty line. With m37 the list stays busy after the drain,
because the parked tracker's reason still reads PARK_WB, so the last victim
parks with nothing left to wake it, and the cycle watchdog ends the run
(seed 406, zero initial state), with 16 requests left open.

Each directed test in ``dv/top/tests/th_tests_mutant.svh`` checks the
behaviour that its row breaks, with expected values from the specification,
as given in the following table.

=====================  =====  ===============================================
Test                   Row    Check
=====================  =====  ===============================================
``mt_zero_clean_slc``  m15    WriteUniqueZero and WriteNoSnpZero over a clean
                              SLC copy invalidate the copy and write the zero
                              line down as one WriteNoSnpFull (interface
                              sections 4.5 and 4.6)
``mt_no_snp_sf``       m30    WriteNoSnpFull leaves the SF entry of a shared
                              line unchanged, so a later WriteUniqueFull
                              snoops both sharers (interface section 4.5)
``mt_tag_scrub_miss``  m13    A flipped SLC tag bit seen by a pass to another
                              line of the set is written back corrected, and
                              CE_COUNT counts it once (microarchitecture
                              section 2.4)
``mt_slc_counts``      m39    PERF2 counts a request whose line is valid in
                              the SLC at its pass and PERF3 one whose line is
                              not (interface section 5, registers section 8)
``mt_wb_park``         m37    Victims park on the write-back list only while
                              the pool is full, and the list is empty again
                              once the pool has drained
=====================  =====  ===============================================

Each slice-testbench build of a mutant takes its own 10 GB slot.

10. Coverage
============

``make coverage`` runs ``dv/run_tests.sh`` with ``COVERAGE=1``, which builds
every unit and top-level test with Verilator's ``--coverage-line`` and has
each run write its own data file. The data of the passing runs is merged with
``verilator_coverage --write`` and reported as line and branch points per
unit against the 90% target. ``make ci`` runs the tests this way, so the test
lists run once and give both their results and the coverage. The target
fails when a test fails, when no data was written, or when a unit misses 90%
and ``dv/coverage/known_misses.txt`` does not list it with its reason. A
listed unit that meets the target is reported. ``dv/coverage/run.sh
--report`` reports the last data again.

Verilator counts a line point for each statement block, over the source
lines of the block, and a branch point for each arm of an ``if`` or
conditional operator. Continuous assignments carry no point. The branch data
has one record per instance, and a branch is counted once per source line and
kind, taken when any instance took it. A unit is the group of files that
``draw.sh`` uses, with the FIFO, arbiter, RAM, SECDED and link files counted
as the library.

10.1 Exclusions
---------------

Each exclusion is listed with its reason in ``dv/coverage/exclusions.txt``.
They are given in the following table.

==================  ========================  ================================
Files               Region                    Reason
==================  ========================  ================================
rtl/\*.sv           Every block from ifndef   Assertion and checker code, which
                    SYNTHESIS to its endif    synthesis never sees
rtl/th_rr_arb.sv    Function index_bit_mask   Constant function, called only
                                              for localparams at elaboration
rtl/th_ram_1r1w.sv  Functions tile_count and  Constant functions, called only
                    pick_kind                 for localparams at elaboration
==================  ========================  ================================

10.2 Results
------------

The figures below come from the coverage run inside ``.ci/run`` on a clean
clone of this release (353 runs of the unit and top-level lists on both
builds, every one passing). Only passing runs add their points.

============  ================  ======  ================  ======  ======
Unit          Line points       %       Branch points     %       90%
============  ================  ======  ================  ======  ======
library       56 / 56           100.0%  70 / 70           100.0%  met
th_atomic     77 / 77           100.0%  91 / 91           100.0%  met
th_dat_tx     16 / 16           100.0%  27 / 27           100.0%  met
th_dbuf       69 / 69           100.0%  46 / 46           100.0%  met
th_excl       17 / 17           100.0%  34 / 34           100.0%  met
th_hazard     148 / 148         100.0%  102 / 102         100.0%  met
th_home       27 / 27           100.0%  39 / 41           95.1%   met
th_ingress    239 / 239         100.0%  244 / 244         100.0%  met
th_mem        171 / 176         97.2%   116 / 116         100.0%  met
th_mem_pool   29 / 29           100.0%  33 / 33           100.0%  met
th_regs       140 / 140         100.0%  161 / 161         100.0%  met
th_sf         37 / 37           100.0%  27 / 27           100.0%  met
th_slc        115 / 115         100.0%  98 / 98           100.0%  met
th_snoop      91 / 91           100.0%  76 / 76           100.0%  met
th_tag_array  17 / 17           100.0%  37 / 37           100.0%  met
th_tracker    510 / 512         99.6%   729 / 733         99.5%   met
============  ================  ======  ================  ======  ======

96 line and 317 branch records fell in excluded regions.

The points that no run reached are grouped by cause in the following table.
The table was made from an earlier run, on the RTL before the tracker's pick
and read split and before th_mem's write-back pool moved into th_mem_pool, so
its line numbers are those of that RTL.

==========  ==========================  ==========  ==========================================
Unit        Lines                       Points      Cause
==========  ==========================  ==========  ==========================================
th_mem      th_mem.sv 169 to 173        5 line      Return arms of ``down_opcode``. They are
                                                    run (the arms of ``wanted_of`` that
                                                    depend on them are hit), but Verilator
                                                    counts none of them
th_mem      th_mem.sv 366               1 branch    A picked write-back held because the
                                                    issue slot is taken. Only the th_mem
                                                    unit tests reach it, and their runs
                                                    failed
th_home     th_home.sv 442, 444         2 branch    Atomic wait counters held at their
                                                    maximum. The guard stops new SLC data
                                                    commands after 4 cycles of waiting, and
                                                    no atomic waited 63 cycles
th_tracker  th_trk_decide.sv 286 to     3 line,     A pass that needs a victim tracker
            288, th_trk_table.sv 762    11 branch   while no internal tracker is free, its
            to 765, 780 to 783, 913 to              park, the hand-over of the freed
            915                                     tracker and its wake
th_tracker  th_trk_decide.sv 290 to     3 line      A pass parked for lack of a write-back
            292                                     entry. No test drives it
th_tracker  th_trk_decide.sv 357, 359   2 branch    ReadClean and ReadNotSharedDirty that
                                                    snoop an owner with DCT off
th_tracker  th_trk_decide.sv 746 to     3 branch    Persist form of a copy-back over a
            748                                     clean SLC copy
th_tracker  th_trk_table.sv 861         1 branch    A WriteBackPtl that misses the SLC and
                                                    allocates, then sends its data with
                                                    Resp I after losing the line to a snoop.
                                                    No test drives it
th_tracker  th_trk_table.sv 756, 771    2 branch    A victim entry with no presence bit, and
                                                    a hazard wake of a tracker in another
                                                    state. Not analysed
==========  ==========================  ==========  ==========================================

Three top-level tests aim at the reachable tracker groups of this table.
They are given in the following table.

====================  ========  ===================================================
Test                  Builds    Stimulus and checks
====================  ========  ===================================================
rs_fallback_no_dct    reduced,  With DCT off, ReadClean and ReadNotSharedDirty to a
                      full      line held UD by cluster 1. Exactly one SnpClean or
                                SnpNotSharedDirty to the owner, CompData from the
                                slice, grant SC with the model's data, requester in
                                the SF, read-back and memory image
bi_victim_park        reduced   Twelve reads push UD owners out of a full SF set
                                while snoops take 300 to 400 cycles to arrive, which
                                is more back-invalidations than the four internal
                                trackers. Every reader holds its line, at most four
                                owners keep theirs, one back-invalidation per new
                                line, SF superset, memory image and read-back
cw_persist_slc_clean  reduced,  WriteBackFullCleanShPerSep from a UD owner over a
                      full      clean SLC copy. Endings of sections 4.4 and 4.9,
                                one CleanSharedPersistSep down, no SLC copy left, the
                                persistent array holds the owner's line, read-back
====================  ========  ===================================================

These tests pass on the builds listed and are in the figures above.

The write count that tb_th_mem expects includes DWT writes, as PERF7 counts
them, so the th_mem unit runs pass and are in the figures above.

11. Formal Proofs
=================

11.1 Harnesses
--------------

Each proof under ``dv/formal/`` is one harness module that instantiates a unit
by its ports at a small size, drives it from a free 64-bit stimulus word and
checks its outputs against a small reference written from the unit's
specification. Stimulus that the unit's rules forbid is masked off in the
harness (a pop of an empty FIFO, a take of a tracker not offered), so the same harness runs under
SymbiYosys and under simulation. Where ordering is checked, one item is
picked by the stimulus as it enters and is followed through, together with
the number of items ahead of it.

Every property is written twice in its harness. Under ``FORMAL`` it is an
immediate assertion in a clocked block, which is the form that Yosys's
``read_slang`` accepts. Otherwise it is the same expression as a concurrent
SVA assertion with ``disable iff (!i_rst_n)``. The second form is run by
``th_fv_tb``, a Verilator testbench that drives the harness with
``$urandom`` on seed 1 for 200,000 cycles and resets it for two to five
cycles about every 20,000 cycles. One build holds every harness, and
``+HARNESS=name`` takes only the named one out of reset. The testbench fails when the harness
reports no completed watched event over the whole run (a watched item
delivered, or a watched request granted after waiting), so a mirror cannot
pass without exercising its main property.

``make formal`` runs every proof of ``dv/formal/proofs.txt`` and then its
mirror, prints one line per proof with its method and result, and fails when
a proof fails, errors or is undecided, or when a mirror fails. A proof that
runs past ``PROOF_TIME_LIMIT`` (900 s) counts as undecided, and a missing
tool (sby, Yosys, ABC, yosys-smtbmc, Yices, Bitwuzla or Verilator) fails the
run before any proof starts. A row of ``proofs.txt`` marked ``xfail`` is a listed
known issue, and its failure is printed but does not fail the run. A row
marked ``mirror-xfail`` lists its mirror alone, so its proof must still
pass. ``make
ci`` runs ``make formal`` beside lint, elaboration and the tests. An unbounded proof uses ABC's PDR engine, except the ingress pool
proof, which uses k-induction with Bitwuzla (section 11.3). A bounded check
states its depth in cycles from reset, with reset held in the first cycle.

11.2 Properties
---------------

The properties of each harness are given in the following table.

==================  ===========================================================
Harness             Properties
==================  ===========================================================
th_fv_fifo          Count and flags match the number of items held. The
                    watched item leaves intact after exactly the items pushed
                    before it, so none is lost, duplicated or reordered
th_fv_link          th_link_tx feeds th_link_rx directly. The watched flit
                    leaves the receiver intact after exactly the flits
                    accepted before it. Transmit credits, the flit on the
                    wire, buffered flits and owed slots add up to the receive
                    depth. The buffer never overflows. A transmitter holding
                    a credit takes its flit, and an owed credit is returned in
                    the cycle after a cycle with the receiver enabled
th_fv_rr_arb        One-hot grant, only to a requester, whenever any request
                    is up, with a matching index. The grant is the first
                    requester at or after the index following the last taken
                    grant (index 0 after reset). A request held continuously
                    is passed over by at most N-1 taken grants
th_fv_ingress_pool  Fresh and internal offers name free trackers and never the
                    same one. A held offer names a tracker held for the class
                    asked. Requests hold no more than the pool, and the
                    classes together, each counted at no less than its floor,
                    claim no more than the pool. From the third cycle after
                    reset a class below its floor may always take. An internal
                    tracker is freed no earlier than the second cycle after
                    its take, because it commits at P3 and th_ingress
                    registers every free. The pool's own registers agree
                    with the reference. Every tracker is in exactly one of
                    the free mask, a candidate register, the internal take
                    register, the held mask and the busy mask, the one that
                    its reference state names. A tracker held or given to a
                    request keeps its class, candidates name trackers of the
                    pool, and the usage counts, reservations and shared cap
                    match the reference. A class is inside its reservation
                    exactly while it holds fewer trackers than its floor,
                    and the pool room given to th_ingress is the pool less
                    the trackers that requests hold. Reservations at their
                    floors are flagged as fitting the pool
th_fv_excl          Passes flow through P1 to P3 one per cycle, never two to
                    one line at once. A non-snoopable exclusive store passes
                    exactly when its LPID's entry holds its line, judged after
                    the update of the pass in P3. Between two exclusive loads
                    to a line at most one exclusive store to it passes
th_fv_hazard        Passes are launched at P0, which th_hazard registers, and
                    flow through P1 to P3 under the same-set interlock,
                    with releases, SF victims and write-back entries in any
                    cycle. The reference keeps each line's entries as a queue
                    in arrival order. Match, own and tail at P2 agree with the
                    queue at P1, so a line never has two owners and a waiter
                    links behind the last entry. Only the head of a queue that
                    was handed its line is woken, never twice and within 4
                    cycles, so no entry is lost or duplicated. The own record
                    and the lock masks follow the queue's records, including
                    the SF way that a write-back entry takes from its first
                    waiter and passes to it. A victim tracker waits exactly
                    when its line has a chain. Set/way maintenance passes
                    enter with any tracker index, at the address of their
                    SLC set, which two of the four lines share. Such a pass
                    sees no match and no own record, and because it has no
                    line of its own, its SF and SLC lock masks hold every
                    record of its SF set and of its SLC set. A maintenance
                    pass that cleans a dirty line with no chain makes a
                    write-back entry, which keeps the line's SLC way for a
                    clean and locks it for other lines
==================  ===========================================================

The progress bound follows from the arbiter's specification. A round-robin
pointer moves past every taken grant, so a waiting requester is passed over
by each other requester at most once. The bound counts taken grants, because
a grant that the consumer leaves in place does not move the arbiter on.

11.3 Results
------------

The results of one run of ``make formal`` (``dv/formal/run.sh``) are given
in the following table. The time is the SymbiYosys run alone, on one core of
the shared machine. The fifo, link and rr_arb rows are from a run of every
row under a load average of about 22. The ingress_pool and excl rows are
from a later run of those rows alone, under a load average of 20 to 35. The
hazard and hazard_cover rows are from a run of those two rows alone after
th_hazard took its pass at P0, under a load average of about 30.

====================  ==================================  ==============  ===========  ======  ======
Proof                 Unit and size                       Property        Method       Result  Time
====================  ==================================  ==============  ===========  ======  ======
fifo                  th_fifo, depth 3, width 4           Order, count    Prove (PDR)  PASS    2 s
link                  th_link_tx with 3 credits and       Order,          Prove (PDR)  PASS    2 s
                      th_link_rx with depth 2, width 4    credits,
                                                          return
rr_arb_n4             th_rr_arb, N = 4                    Grant order,    Prove (PDR)  PASS    1 s
                                                          progress
rr_arb_n20            th_rr_arb, N = 20 (two-level pick)  Grant order,    Prove (PDR)  PASS    121 s
                                                          progress
ingress_pool          th_ingress_pool, 6 trackers, 1      Ownership,      Prove (k=2)  PASS    10 s
                      internal, floors 1, 1, 1, 1         floors,
                                                          bookkeeping
excl                  th_excl, 3 LPIDs, 2 lines           Monitor, race   Prove (PDR)  PASS    130 s
hazard                th_hazard, 2 trackers, 1 write-     Owner, order,   Prove (PDR)  PASS    74 s
                      back entry, 4 SF sets, 2 SLC sets,  wake, records,
                      4 lines, maintenance passes         victim,
                                                          maintenance
hazard_cover          th_hazard as above                  Hand-off, kept  Cover, 13    PASS    19 s
                                                          way and
                                                          maintenance
                                                          SF lock
                                                          reached
====================  ==================================  ==============  ===========  ======  ======

The ingress pool harness holds invariants on the pool's own registers
(``p_states``, ``p_classes``, ``p_slots`` and ``p_counts``) beside its
properties, and is proved by k-induction with Bitwuzla at k = 2. An
immediate assertion in a clocked block is checked one step after the state
it samples, so k = 2 is one step of induction on the design state. Arrays
are mapped to flip-flops before the SMT export (``memory_map``), so the
solver sees bit-vectors only. With the same invariants, PDR left
``p_counts``, ``p_floor`` and ``p_may_take`` open after 14 minutes, because
ABC proves each property alone and does not use the others as lemmas.
k-induction at k = 2 took 12 minutes with Boolector and about 4 with Yices
on the loaded machine. The LPID monitor needed no added invariant. PDR
proves it in 16 s, after 112 s spent writing the AIG of the unit's 64
monitor entries.

One-line faults put into copies of the RTL show that each new property can
fail. Each failure was traced by a bounded check with Bitwuzla or Yices,
and the proof itself no longer passed. k-induction ended UNKNOWN on the
same property, and PDR found the failing output at the same step, after
which SymbiYosys stopped with ERROR while converting the trace.
The faults and their first failures are given in the following table.

===============  ==================================================  ==============  ====
Unit             Fault                                               Fails           Step
===============  ==================================================  ==============  ====
th_ingress_pool  A tracker taken by an internal flow is never        ``p_states``    5
                 marked busy (``int_onehot`` left out of
                 ``busy_nxt``)
th_ingress_pool  A fresh take writes ``i_held_class`` into           ``p_classes``   4
                 ``class_r``
th_ingress_pool  An internal candidate is filled into the slot       ``p_slots``     3
                 behind an empty head (``int_fill_slot`` inverted)
th_ingress_pool  A take counts against the reservation while the     ``p_counts``    5
                 class is at its floor (``<=`` for ``<`` in
                 ``to_reserved``)
th_excl          An exclusive store passes although the pass in P3   ``p_monitor``   6
                 rewrites its LPID's entry (``own_rewritten`` left
                 out of ``monitor_pass``)
th_hazard        The SF lock compare leaves out entries at the       ``p_maint``     6
                 pass's address instead of entries of its line, so
                 a maintenance pass drops its address's record
===============  ==================================================  ==============  ====

The cover task reaches the first waiter inheriting the SF way that a
write-back entry took from it at step 12, a pass locked out of the SLC
way that a set/way clean kept at step 7, and a maintenance pass that finds
an SF way of its set locked at step 7, so the proof cannot hold merely
because any of them is never reached. Two faults were put into copies of
th_hazard to check that the maintenance properties can fail. Keeping the
line compare on a maintenance pass failed ``p_owner`` at step 6, and
dropping the way that a set/way clean keeps failed ``p_maint`` at step 6.
At three trackers a bounded check took 143 s to reach depth 8, so the proof
runs at two, one for the pass and one for its victim or waiter.

The ingress pool's mirror used to fire th_ingress_pool's own assertion
``a_free_busy`` about 13 cycles after reset. A bounded check with that
assertion added to the proof traced it to the harness, which freed an
internal tracker in the cycle after its take, while the pool marks a taken
tracker busy only in the next cycle (microarchitecture section 2.5). The
slice cannot do this, because the tracker commits at P3 and th_ingress
registers every free, so the harness now holds such a free off for one
cycle. The same check then passed to depth 9.

The mirrors ran 200,000 cycles each on seed 1 with 11 resets, from one
Verilator build of ``th_fv_tb``. The hazard mirror once stopped on
th_hazard's own assertion ``a_p1_not_waiter``, on a maintenance pass whose
tracker index named a waiting tracker. The pass needs no tracker
(microarchitecture section 2.6), so the assertion leaves maintenance passes
out. The watched events counted over each run are given in the following
table.

============  ======  ============  =====
Mirror        Hits    Mirror        Hits
============  ======  ============  =====
fifo          26,520  ingress_pool  171
link          17,893  excl          3,032
rr_arb_n4     10,140  hazard        168
rr_arb_n20    3,019
============  ======  ============  =====

11.4 Not Covered
----------------

The following are not covered by a proof yet:

* th_hazard with more than two trackers or one write-back entry, and with
  ways other than the fixed ones of the harness. Its mirror runs the size of
  the proof.
* The snoopable exclusives of th_excl, which pass on the SF presence vector,
  and the copy-back path that marks monitor entries until its data arrives.
  The harness ties ``i_p2_snoopable``, ``i_p3_copy_back`` and ``i_cb_valid``
  low.
* th_ingress_pool with nonzero reservation registers (``i_reserve`` is tied
  to zero, so every reservation is its floor).
