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
=====================  ======================================================

The SF check reads each entry from the bank write buffer when the buffer
holds its row, otherwise from the RAM model. Under traffic a snoop decided at
P3 reaches its cluster a few cycles after the SF row dropped that cluster, so
a periodic check reports a missing presence bit only after seeing it at three
checks in a row (2,000 cycles apart). The check at the end of a test, after
the slice has been idle, is exact.

The MAINT register is checked with OP, SET and WAY read as RW fields that keep
their last written values after the command finishes.

3. Fault Injection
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

4. Test List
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

5. Acceptance Run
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

6. Not Yet Covered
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
