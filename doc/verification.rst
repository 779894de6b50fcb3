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
``tb_th_home``           Clock, reset, watchdog, node wiring, port monitors,
                         directed and random tests, test selection
``th_tb_cluster``        32 cluster caches (UC, UD, SC, SD, I) with silent
                         clean eviction, request issue, retry and PCrdGrant
                         handling, snoop answers and the random request stream
``th_tb_subordinate``    Eight DDR and two persistent-memory subordinates with
                         DMT, DWT, ReadNoSnpSep, ReadReceipt, cancellation,
                         per-address ordering, error injection and a volatile
                         write buffer
``th_tb_link_mesh``      One credit link per channel between the slice and
                         every node, with random credit stalls
``th_tb_apb``            APB4 requester tasks
``th_tb_checkers``       Model assertions, SF superset, final image, array
                         access and fault injection
``th_tb_seq_check``      Message sequence of every transaction against the
                         flow tables of the interface specification
``th_tb_home_stub``      A sequential stand-in for the slice, used only to
                         test the testbench itself (``TB_HOME_STUB``)
=======================  =====================================================

Loops over clusters, subordinates, ways and words use variable bounds, and the
array accessors read one entry or one word at a time. Verilator inlines every
task and function at its call site and unrolls loops with constant bounds, so
both rules are needed to keep the generated C++ small.

2. Reference Model and Checkers
===============================

``th_ref_pkg`` holds, for every line touched, the list of whole-line versions
in serialization order. A store by a cluster holding the line unique is
ordered at once. An immediate write is a pending version from the cycle its
data leaves the cluster and is ordered at the cycle the slice sends its Comp,
CompDBIDResp, or for DWT the Comp after the subordinate's Comp. Read data must
equal a version that was the latest at some cycle between the request and the
data, or a pending version whose data had been sent. Lines that were never
written hold a pattern derived from their address.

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
Final image            ``+IMAGE_CHECK``: with no dirty cluster copy, a valid
                       SLC copy holds the latest version, and memory does
                       unless the SLC copy is dirty. Every valid cluster copy
                       holds the latest version in every test
Credits                Every RetryAck is matched by exactly one PCrdGrant
Message sequences      Every transaction takes one legal sequence of its
                       flow (section 3)
=====================  ======================================================

The SF check reads each entry from the bank write buffer when the buffer
holds its row, otherwise from the RAM model. Under traffic a snoop decided at
P3 reaches its cluster a few cycles after the SF row dropped that cluster, so
a periodic check reports a missing presence bit only after seeing it at three
checks in a row (2,000 cycles apart). The check at the end of a test, after
the slice has been idle, is exact.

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
Snoop                          The tracker, else the oldest request on the
                               line that has no tracker yet, else a flow of
                               the slice itself (QoS 0xF)
Snoop answer, CompAck, write   The tracker in TxnID
data to the slice
Downstream request             ReturnNID and ReturnTxnID for DMT, Sep and
                               DWT, else the line's running transaction with
                               the same QoS, else an SLC write-back
Subordinate response and data  The downstream TxnID
Data to a subordinate          The DBID that the subordinate gave
=============================  ==============================================

A message that no open transaction expects is an error at once. A record is
checked when the test ends, or earlier once it matches a legal sequence and
has been quiet for 5,000 cycles.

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
                            DCT (snoop data, SLC, memory, DMT, Sep)
ReadNoSnp                   SLC, memory, DMT, Sep
CleanUnique, MakeUnique     No others, others, and for CleanUnique dirty data
Evict, StashOnce            Evict, with and without the stash snoop
CleanShared,                No dirty data, dirty data (to the SLC or written
CleanInvalid, MakeInvalid   down), invalidate
CleanSharedPersist(Sep)     Comp after CompCMO and Persist, Comp then
                            Persist, CompPersist
WriteNoSnp, WriteUnique     DWT, DWT cancelled, no snoops or snoops (SLC,
                            written down, allocated, cancelled), ordered
WriteZero,                  As the immediate writes without data, and with
WriteUniqueFullStash        the stash snoop after Comp
CopyBack                    Kept or dropped, written down, allocated and
                            filled from memory
WriteEvictOrEvict           Comp and CompAck
WriteCmo, WritePersistCmo   Write, then CompCMO, or CompCMO and Persist, or
                            CompPersist, with and without DWT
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
                         only from the error responder, with DBID 0xFF on
                         CompDBIDResp)
CompData to R            HomeNID, all bytes enabled except for atomics
Snoops                   SrcID, TxnID the tracker, never to R except for
                         atomics, one open snoop per cluster, DoNotGoToSD on
                         every non-forwarding snoop, FwdNID and FwdTxnID of
                         R on forwarding snoops, StashNID on stash snoops
Snoop answers            From a snooped cluster, allowed by the snoop
                         opcode's row of the snoop table
DCT and DMT data         TxnID of R, HomeNID, DBID the tracker (DCT) or the
                         downstream TxnID (DMT), Resp UC from a subordinate
Write data from R        TxnID the DBID given, byte enables inside the window
                         and whole for line-sized writes, none on
                         WriteDataCancel and CopyBackWrData Resp I
Downstream requests      Target a subordinate, TxnID 0x80 plus an index not in
                         use, ReturnNID the slice unless DMT, Sep or DWT,
                         ExpCompAck on DMT, QoS of the request (0xF for the
                         slice's own flows)
Downstream write data    Full for WriteNoSnpFull, partial for WriteNoSnpPtl,
                         one flit after the subordinate's DBIDResp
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
the rest of its checks. The named checks are given in the following table.

=================  ==========================================================
Name               Check
=================  ==========================================================
DmtExpCompAck      A DMT ReadNoSnp sets ExpCompAck
SliceFlowQos       Snoops and downstream requests of the slice's own flows
                   carry QoS 0xF
=================  ==========================================================

3.5 Failing on purpose
----------------------

The checker was run twice on a scratch copy of the testbench, with the
reduced build, to show that it fails a test that is otherwise clean. The
runs and their results are given in the following table.

==================================  ============  ===========================================
Change in the scratch copy          Run           Result
==================================  ============  ===========================================
The subordinate model drops the     rs_dmt,       FAIL: "DMT read without data, ReadReceipt
ReadReceipt of its first DMT read   seed 3        or CompAck" and no legal sequence. The
                                                  same run without the drop passes
flow_rs_dmt expects "no others,     flow_rs_dmt,  FAIL: "saw legal condition 'no others,
memory" for its first read          seed 102      DMT', expected 'no others, memory'"
==================================  ============  ===========================================

Both runs used ``+SEQ_REPORT_ONLY=DmtExpCompAck,SliceFlowQos`` so that only
the deliberate fault was counted.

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
============  =============================  ================================

A flip is applied after the slice has been idle long enough for the bank
write buffers to drain, because a flip into the RAM copy of a buffered row
would be overwritten.

5. Test List
============

The top-level tests are listed in ``dv/tests/cases/top_tests.txt`` and run by
``make test``. They are given in the following table. A measurement test
passes when it has run and printed its figure, and marks a missed target with
``MISS``.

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
reset_mid               Reset in mid-traffic, access after reset             full      15
random_hot              Random traffic on a hot set, SF and image checks     full      16
random_wide             Random traffic on a wide set, SF and image checks    reduced   17
slc_hit_latency         SLC hit latency against 14 cycles                    full      18
reset_maint             Maintenance written in the first cycle after reset   full      19
rs_owner_no_dct         DCT disabled, dirty write-back after the snoop       full      20
err_single              Single-bit flips in SLC data, poison, SLC tag and    reduced   21
                        SF tag, corrected data and the error log
dct_latency             DCT snoop latency alone and during a 31-target       reduced   22
                        invalidation, against 8 cycles
ru_sharers              ReadUnique from one of 32 sharers                    reduced   23
======================  ===================================================  ========  =====

A test that fails because of the design stays in the list marked ``xfail``
and is listed as a known issue in the README.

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
flow_clean_unique           CleanUnique with no others, clean sharers and a     reduced   131
                            dirty owner
flow_make_unique            MakeUnique with no others and with sharers          reduced   132
flow_evict_stash            Evict, WriteEvictOrEvict, StashOnce with and        reduced   133
                            without a stash target
flow_clean_shared,          CMO over an absent, a clean shared, a dirty owned   reduced   134 to 136
flow_clean_invalid,         and an SLC-dirty line
flow_make_invalid           
flow_<write>_<form>         WriteNoSnpFull, WriteNoSnpPtl, WriteUniqueFull and  reduced   137 to 156
                            WriteUniquePtl, each with DWT, DWT and CompAck,
                            no DWT, no DWT and CompAck, and ordered
==========================  ==================================================  ========  ========

6. Acceptance Run
=================

The acceptance run is 200,000 random requests, 100,000 on the hot set and
100,000 on the wide set, on fixed seeds with all checks on. It uses the same
binaries as ``make test``, with a larger request count and watchdog:

.. code-block:: sh

   build/test/top_full/sim +verilator+rand+reset+2 +verilator+seed+16 \
     +TEST=random_hot +STALL_PCT=20 +REQUESTS=100000 +WATCHDOG=5000000 \
     +SF_CHECK +IMAGE_CHECK
   build/test/top_reduced/sim +verilator+rand+reset+2 +verilator+seed+17 \
     +TEST=random_wide +STALL_PCT=20 +REQUESTS=100000 +WATCHDOG=5000000 \
     +SF_CHECK +IMAGE_CHECK

Each run passes when it prints ``PASS random_hot`` or ``PASS random_wide``.
Both commands have been run once on the reduced build, with the results given
in the following table.

===========  =======  ========  =======  =========  ===============  ======
Test         Seed     Requests  Cycles   SF checks  Worst latency    Result
===========  =======  ========  =======  =========  ===============  ======
random_hot   16       100,004   744,184  373        10,367 cycles    PASS
random_wide  17       100,553   437,026  216        5,053 cycles     PASS
===========  =======  ========  =======  =========  ===============  ======

The hot set is four lines and the wide set 550, so the final image covers few
SLC lines (4 and 75). The full build has not run the acceptance counts.

7. Not Yet Covered
==================

The following are not covered by a test yet:

* The six review cases R15 to R20 other than the poison-bit flip (SF victim
  with an SLC write-back in flight, copy-back from a cluster that lost the
  line into a new SLC way, downstream TxnID reuse, 16 woken ReadShared behind
  WriteBackFull in one SF set, dirty snoop data into a clean SLC copy then
  eviction).
* Double-bit flips, the stuck tag bit of finding R7, and subordinate DERR on
  an allocating fill and on a DMT read. The cluster model fails on poisoned
  CompData, so double-bit data tests need it to expect poison first.
* The retry-wait report per QoS class on the wide set, the hot set and the
  single-line convoy, and the 50/50 throughput and memory-bound figures.
* Write Zero, atomics, exclusives, CMOs, persistence and stash at the top
  level.
* The counterexample cases of the protocol model.
* Flow tests of the persistent CMOs (CleanSharedPersist and
  CleanSharedPersistSep) and of the combined write-plus-CMO requests, because
  the cluster model does not issue them. Their rows in the sequence checker
  have not met a transaction yet. Write Zero, atomics and WriteUniqueFullStash
  meet the checker only in the feature tests.
* A delayed CompAck on a write and a cancel issued by a subordinate. Both
  hooks exist in the models and no flow test uses them yet.

8. Formal Proofs
================

8.1 Harnesses
-------------

Each proof under ``dv/formal/`` is one harness module that instantiates a unit
by its ports at a small size, drives it from a free 64-bit stimulus word and
checks its outputs against a small reference written from the unit's
specification. Stimulus that the unit's rules forbid is masked off in the
harness (a pop of an empty FIFO, a request from an age-matrix entry that is
not set, a take of a tracker not offered), so the same harness runs under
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
reports no completed watched event (a watched item delivered, or a watched
request granted after waiting), so a mirror cannot pass without exercising
its main property.

``make formal`` runs every proof of ``dv/formal/proofs.txt`` and then its
mirror, prints one line per proof with its method and result, and fails when
a proof fails, errors or is undecided, or when a mirror fails. It is not part
of ``make ci``. An unbounded proof uses ABC's PDR engine. A bounded check
states its depth in cycles from reset, with reset held in the first cycle.

8.2 Properties
--------------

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
th_fv_age_arb       One-hot grant whenever any request is up, with a matching
                    index. The grant is the requester that was set longest ago.
                    A request held continuously waits for at most N-1 grants
                    that are taken and cleared
th_fv_ingress_pool  Fresh and internal offers name free trackers and never the
                    same one. A held offer names a tracker held for the class
                    asked. Requests hold no more than the pool, and the
                    classes together, each counted at no less than its floor,
                    claim no more than the pool. From the third cycle after
                    reset a class below its floor may always take
th_fv_excl          Passes flow through P1 to P3 one per cycle, never two to
                    one line at once. A non-snoopable exclusive store passes
                    exactly when its LPID's entry holds its line, judged after
                    the update of the pass in P3. Between two exclusive loads
                    to a line at most one exclusive store to it passes
==================  ===========================================================

The progress bounds follow from the units' specifications. A round-robin
pointer moves past every taken grant, so a waiting requester is passed over
by each other requester at most once. The age matrix grants the oldest
requester and a newly set entry becomes the youngest, so only entries set
before the waiting one can be granted ahead of it, and there are at most N-1
of them. In both arbiters the bound counts taken grants, because a grant that
the consumer leaves in place does not move the arbiter on.

8.3 Results
-----------

The results of one run of ``make formal`` are given in the following table.
The time is the SymbiYosys run alone, on one core of the shared machine.

====================  ==================================  ==============  ===========  ======  ======
Proof                 Unit and size                       Property        Method       Result  Time
====================  ==================================  ==============  ===========  ======  ======
fifo                  th_fifo, depth 3, width 4           Order, count    Prove (PDR)  PASS    1 s
link                  th_link_tx with 3 credits and       Order,          Prove (PDR)  PASS    1 s
                      th_link_rx with depth 2, width 4    credits,
                                                          return
rr_arb_n4             th_rr_arb, N = 4                    Grant order,    Prove (PDR)  PASS    1 s
                                                          progress
rr_arb_n20            th_rr_arb, N = 20 (two-level pick)  Grant order,    Prove (PDR)  PASS    82 s
                                                          progress
age_arb_n4            th_age_arb, N = 4                   Oldest first,   Prove (PDR)  PASS    1 s
                                                          progress
age_arb_n20           th_age_arb, N = 20 (two-level       Oldest first,   BMC, 5       PASS    25 s
                      pick)                               progress
ingress_pool          th_ingress_pool, 6 trackers, 1      Ownership,      BMC, 8       PASS    5 s
                      internal, floors 1, 1, 1, 1         floors
excl                  th_excl, 3 LPIDs, 2 lines           Monitor, race   BMC, 12      PASS    71 s
====================  ==================================  ==============  ===========  ======  ======

PDR at 20 age-matrix entries and at 6 trackers did not finish in eight
minutes, so both are bounded. A depth counts cycles from the reset cycle, so
a depth of 5 covers four cycles of traffic.

The mirrors ran 200,000 cycles each on seed 1 with 12 resets. Every mirror
passed except excl, in which th_excl's own assertion ``a_no_cross_clear``
fails in cycle 21 while the harness's monitor check still holds. The row
fails ``make formal`` until the case is resolved. The watched events counted
after the last reset are given in the following table.

============  =====  ============  =====
Mirror        Hits   Mirror        Hits
============  =====  ============  =====
fifo          1,882  age_arb_n4    65
link          1,320  age_arb_n20   40
rr_arb_n4     730    ingress_pool  75
rr_arb_n20    221    excl          FAIL
============  =====  ============  =====

8.4 Not Covered
---------------

The following are not covered by a proof yet:

* th_hazard (one owner per line, arrival order and release of waiters).
* The snoopable exclusives of th_excl, which pass on the SF presence vector,
  and the copy-back path that marks monitor entries until its data arrives.
  The harness ties ``i_p2_snoopable``, ``i_p3_copy_back`` and ``i_cb_valid``
  low.
* th_ingress_pool with nonzero reservation registers (``i_reserve`` is tied
  to zero, so every reservation is its floor).
