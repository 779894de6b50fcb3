==================================
Tenorite-HN Design Review Findings
==================================

The slice architecture was reviewed by working concrete cases through it.
Each finding below was shown with a failing case, and every finding except
R30 has been fixed in the architecture. The last column gives the planned
coverage, and section 2 gives the tests and runs that exist and their
results.

1. Findings
===========

The findings are given in the following table. Severity is high when the
case corrupts data, hangs or misses a stated target, and medium when it
loses information or bookkeeping without corrupting data.

====  ==============================  ========  ==============================  ==============================
ID    Failing case                    Severity  Fix                             Coverage
====  ==============================  ========  ==============================  ==============================
R1    An SF or SLC way is chosen as   high      Ways of lines with any hazard   planned: SF and SLC set
      victim while its line has a               entry are locked. The way       conflict with a chain on the
      chain in flight, so a waiter              record passes along the chain.  victim line, and the Murphi
      later reads stale memory, or              A full locked SF set parks the  pipeline model with victim
      copy-back data lands under a              pass, and an SLC set with no    choice
      new tag                                   unlocked way does not allocate
R2    Atomic operand and old data     high      Operands go to a separate       planned: AtomicLoad ADD on a
      share one rank-merged buffer,             store in th_atomic, and         line held SD elsewhere, with
      so the operand hides the                  InitialData is taken before     snoop data before and after
      snooped old value                         the result is written           the operand
R3    A forwarding snoop to an owner  high      Every DCT plan holds a          planned: DCT to an owner that
      that dropped the line is not              fallback, and a forwarding      evicted silently and to one
      forwarded, and the read hangs             owner keeps the dirty state     with a copy-back in flight,
                                                                                random runs with silent
                                                                                eviction
R4    An immediate write leaves a     high      The pass invalidates a clean    planned: full and partial
      stale SLC copy that a later               SLC hit, and a dirty SLC hit    immediate writes to lines
      read or eviction returns                  is updated in place without     clean and dirty in the SLC,
                                                DWT                             then read and eviction
R5    An allocating fill that         high      An allocating plan always       planned: DERR on an
      returns an error leaves a                 writes its way, with poison on  allocating fill, then a hit
      valid tag over the previous               error                           returns poison and the log
      occupant's bytes                                                          holds the error
R6    Maintenance or scrub runs       high      Nothing launches and no         planned: APB maintenance in
      during the tag sweep and                  credits are issued until the    the first cycle after reset,
      writes garbage                            sweep ends, and maintenance     and a request on the first
                                                waits behind busy               credit, from random RAM state
R7    A stuck tag bit makes every     high      The replay after a scrub        planned: forced stuck bit in
      pass to its set abort and                 decides on the corrected words  a tag RAM model under traffic,
      replay forever                            and logs a repeat as a hard     traffic completes and the log
                                                error                           shows the hard error
R8    Passes short of a downstream    high      Downstream entries are taken    planned: memory-bound
      entry or victim resource spin             at the send step, short passes  saturation with SLC hits from
      in the replay FIFO and starve             park and are woken oldest-      other clusters, hit latency
      new requests                              first, and P0 serves its        printed
                                                sources round-robin
R9    A DMT read error goes straight  medium    The subordinate sends           planned: DERR on a DMT read is
      to the requester and is never             ReadReceipt with RespErr after  logged
      logged                                    every read
R10   A request from a non-cluster    medium    The source is checked before    planned: non-cluster request
      node is retried into another              the retry path and answered by  while trackers are full,
      cluster's credit slot                     the error responder             credit counts stay exact
R11   Dirty SLC victims hold          high      Dirty victims use the write-    planned: throughput workload
      internal trackers for a                   back pool, and                  with copy-backs that evict
      memory round trip and cap                 INTERNAL_TRACKERS is a floor    dirty lines, figure printed
      throughput near 0.2 lines per
      cycle
R12   A 32-target broadcast holds     high      Forwarding snoops go ahead of   planned: DCT latency measured
      tx_snp and delays a DCT snoop             multicast with one reserved     alone and during a broadcast
      past its 8-cycle target                   credit and a direct P3
                                                hand-off
R13   The reduced build is too large  high      Line buffers in word lanes,     planned: make synth cell and
      to place and route whole on               early whole synthesis, make     flop counts of the reduced
      the available machines                    pnr unit by unit from one       build, make pnr per unit
                                                config and SDC
R14   The retry bounds were never     high      Reservation floors, an age      planned: wide set, hot set and
      computed and fail under a                 limit, and slice writes         single-line convoy saturation
      hot-line convoy                           released at DBIDResp. The       runs printing the longest wait
                                                bounds are computed in the      per class
                                                interface specification
R15   An SF victim whose line still   high      At P2 the victim address is     planned: SF back-invalidation
      has an SLC write-back entry in            compared with every write-back  of a line whose dirty SLC
      flight is not locked, so its              entry, and on a match the       victim is still being written
      dirty snoop data can reach                victim flow waits behind that   back
      memory before the older                   entry
      write-back
R16   A copy-back from a cluster      high      The copy-back plan decides on   planned: copy-back after a
      that has lost the line brings             the data state. State I keeps   snoop took the line, with and
      state I and no bytes, leaving             an existing SLC copy and fills  without an SLC copy and with
      a newly allocated SLC way                 a new way from memory first     allocation on
      holding leftover bytes
R17   A tracker index reused as a     high      Downstream TxnIDs are 0x80      planned: back-to-back reuse of
      downstream TxnID while an old             plus the downstream table       a tracker while a slow
      subordinate response is still             index, and the entry frees      subordinate still owes
      outstanding reaches the new               only after the last             ReadReceipt or Persist
      transaction                               subordinate response and any
                                                DMT CompAck
R18   A woken request is locked out   high      Lock masks exclude ways         planned: chain of three
      of the SF ways recorded by its            recorded by the pass's own      requests on one line in a
      own line's chain, parks and               line, and a pass that misses    full SF set, and the Murphi
      never wakes                               with an inherited record        pipeline model
                                                allocates that way
R19   Dirty snoop data is written     high      At P3 the dirty bit is set on   planned: DCT fallback and
      into an SLC way whose tag says            every SLC copy the plan may     back-invalidation returning
      clean, and is later dropped as            update with snooped dirty       dirty data into a clean SLC
      a clean victim                            data                            copy, then eviction
R20   Stored poison bits have no      medium    Each word's poison bit is       planned: single and double
      protection, so a flip silently            encoded with its data, SECDED   flips on poison bits in the
      poisons or unpoisons a word               over 65 bits, so a data row is  SLC and write-back pool RAM
                                                584 bits                        models
R21   A read of a line buffer row     medium    A read that meets a write of    dbuf_m32 and dbuf_m128 unit
      in the cycle its earlier                  its line takes that write's     tests on macro models that
      write lands gets whatever the             bytes from a one-cycle copy     return random data on a
      register file returns on a                (bypass), so the macro's        same-row read, with the
      same-row collision, which the             collision result is never       collision cover point hit
      macro views leave undefined               used
R22   A flipped bit in a line         medium    One parity bit per byte in a    dbuf unit tests flip data,
      buffer macro reaches the SLC              tenth lane, written under the   poison and parity bits in the
      with fresh check bits                     same mask and checked at the    arrays and check word poison
                                                read, poisons its word and is   and the error output
                                                reported on an error output
R23   The extra th_slc_data write     medium    A read waits only for an        slc unit test. Throughput not
      stage holds every read behind             earlier write to its set and    measured at the top level
      a write to its bank, which                way, or for a write to its
      drops SLC-served throughput               bank in the same cycle
      below 0.85 lines per cycle
R24   The reduced build tiles 36      low       The wrapper picks the least     ram_1r1w_m32, m64 and m200
      64x64 register files with half            area including halos, so 32     unit tests on the three
      their rows unused                         rows use 32x46                  tilings
R25   The cost table leaves out the   low       The cost section gives the      Synthesis of th_dbuf alone at
      per-byte poison flops, the                synthesized result in place     the reduced size
      read-side code conversion and             of an estimate
      hold buffers on flop-to-macro
      nets
R26   The atomic wait guard has no    low       The guard clears when no        planned: a_atomic_wait_bound
      stated clear condition                    atomic request has waited 4 or  in th_home under top-level
                                                more cycles                     atomic traffic
R27   Shared trackers taken before    medium    A class fills its reservation   tb_th_ingress checks every
      the class reservation (full               first and returns shared        acceptance and grant against
      build): class 3 has 16                    trackers first, so it holds a   the rule of interface section
      requests in flight in shared              shared tracker only while its   7.1, and its reservations
      trackers when class 0 floods.             reservation is full. The        phase counts acceptances
      Class 0 is retried at 56 + 8              specification was changed to    made by reservation
      = 64 trackers while the 16                this rule
      class-3 reserved trackers
      stand idle, and it would get
      80 with the reservation first
R28   Aged retries served highest     high      Of the aged queue heads that    tb_th_ingress checks every
      class first: an aged class-0              may take a tracker, the oldest  grant against the oldest-aged
      retry waits behind every                  goes first, whatever its class  rule and fails unless some
      class-1 retry that ages after                                             aged grant went to a lower
      it, so the grants ahead of it                                             class with an older head
      are not limited to older
      retries and the 1,500-cycle
      bound cannot be argued
R29   A cluster's later retries of    high      Every retry is its own queue    ingress and ingress_full check
      one class are aged from the               entry with its own stamp, and   the grant order per retry and
      grant of the earlier one, so              each class queue is granted in  grant later retries as aged.
      a cluster with three class-0              RetryAck order (interface 7.2,  perf_retry_* print the longest
      retries waiting can wait                  microarchitecture 2.5)          wait per class
      about 3 x 600 cycles, past
      the 1,500-cycle bound
R30   A new request passes waiting    high      While any retry waits, a new    ingress_due_grant and a phase
      retries of its class when the             request of any class is         of ingress and ingress_full
      class room exceeds the pending            accepted only if its class      hold every free tracker in
      retries by two. Room counts               room and the free trackers not  internal flows, keep tx_rsp
      reservations, not free                    offered to internal flows both  ready every other cycle and
      trackers, so with every                   exceeded four in the cycle      check that each freed tracker
      tracker busy or held by                   before. The pool keeps the      goes to the due PCrdGrant
      internal flows and a grant                free count. Four covers the
      held back by a busy response              one-cycle-old flag, an
      register, a freed tracker goes            internal refill and a take in
      to the new request and the                one cycle (interface 7.2,
      oldest retry waits again,                 microarchitecture 2.5)
      which the bounds of interface
      7.3 do not allow for
====  ==============================  ========  ==============================  ==============================

2. Coverage Status
==================

The tests and runs that exist for each finding are given in the following
table. Top-level tests are in ``dv/tests/cases/top_tests.txt`` and run by
``make test``. A finding without a row has no test yet and is listed in the
README's known issues.

====  =====================================  ====================================
ID    Test or run                            Result
====  =====================================  ====================================
R1    bi_conflict (reduced, SF superset      Pass. copy_back_conflicts checks the
      check on), copy_back_conflicts         SF superset at random cycles under
                                             every copy-back kind in three full
                                             SF sets and one full SLC set
R2    at_r2_order, at_sd_sharers             Pass, with both arrival orders of
                                             snoop data and operand reached
R3    rs_owner_evicted, wb_race, random_hot  Pass. The random runs drew silent
      60 and random_wide 61 (silent          evictions, snoops meeting a
      evictions, copy-backs started to race  copy-back and copy-backs sent in I
      snoops)                                (``+EXPECT_RACES``)
R4    wu_slc                                 Passes
R5    al_fill_error_read,                    Pass. The way is written with
      al_fill_error_atomic                   every poison bit set, the CompData
                                             of the errored fill carries DERR
                                             and the next read hits the way and
                                             returns poison
R6    reset_maint, maint_sweep,              Pass: the request on the first
      maint_first_cycle                      credit, the APB access and the
                                             maintenance command written
                                             during the sweep all complete
R7    err_stuck_tag                          Passes. A stuck SLC and a stuck SF
                                             tag bit each end in ERR_TAG_HARD
                                             while traffic to other sets
                                             completes
R8    perf_mem_hit (``make perf``)           Run on earlier RTL only. The
                                             figures are in the README's
                                             measured results
R9    err_sub_resp                           Passes, the DERR of a DMT read is
                                             logged from its ReadReceipt
R10   nonclust                               Passes
R11   perf_copy_back (``make perf``)         Run on earlier RTL only. The
                                             figure is in the README's
                                             measured results
R12   dct_latency                            Passes. The latency is in the
                                             README's measured results
R13   ``make synth``, ``make pnr``           The reduced build was synthesized
                                             on earlier RTL, and three of its
                                             units have been laid out. The
                                             figures are in the README's
                                             measured results
R14   retry, perf_retry_hot,                 retry passes with every RetryAck
      perf_retry_wide, perf_retry_convoy,    matched by one PCrdGrant. The
      perf_retry_top (``make perf``)         workloads were run on earlier RTL
                                             only, and their longest waits are
                                             in the README's measured results
R15   r15_bi_wb_inflight                     Passes, the miss arrives during the
                                             write-back in 6 of 6 rounds
R16   r16_copy_back_state_i                  Passes
R17   r17_txn_reuse                          Passes
R18   r18_chain_full_set                     Passes
R19   r19_dirty_into_clean                   Passes
R20   err_single, err_flip                   Pass. A single poison flip is
                                             corrected, a poison and check
                                             flip returns the word poisoned,
                                             and a double flip in the
                                             write-back pool reaches memory as
                                             poison, each logged with its line
R21   dbuf, dbuf_m32, dbuf_m128              Pass, every read exact through
                                             same-row collisions
R22   dbuf, dbuf_m32, dbuf_m128              Pass, each read port reports its
                                             own parity errors, both in one
                                             cycle where both fail. The error
                                             is logged under SOURCE 6 with its
                                             tracker's line, which no
                                             top-level test flips yet
R23   slc                                    Passes
R24   ram_1r1w_d13, m32, m64, m200           Pass
R25   th_dbuf alone through syn/synth.sh     Within the 50,000-cell limit, with
      at the reduced size                    the figures in microarchitecture
                                             section 3.8
R26   ``a_atomic_wait_bound`` in th_home     The assertion is active in every
                                             top-level test, and the atomic
                                             tests and random lines drive
                                             atomics
R27   ingress, ingress_full (unit tests)     Pass
R28   ingress, ingress_full (unit tests)     Pass, with older aged heads of a
                                             lower class granted first in every
                                             phase from saturation on
R29   ingress, ingress_full (unit tests)     Pass. The model queues every retry
                                             with its own stamp and checks each
                                             grant against it, and the age-limit
                                             phase grants later retries of a
                                             cluster as aged
R30   ingress_due_grant, ingress,            Pass. On the RTL before the fix
      ingress_full (unit tests)              ingress_due_grant fails on seeds 1
                                             and 2 at the first released tracker,
                                             which goes to a new request while
                                             six retries wait
====  =====================================  ====================================

3. Protocol Model Findings
==========================

The Murphi models (``make model``, doc/protocol_model.rst) found the cases in
the following table. Each was run with the fix removed to show the model
fails, and with the fix in place to show it passes.

=====================================  ========  =============================  ==============================
Failing case                           Severity  Fix                            Coverage
=====================================  ========  =============================  ==============================
A waiter links at P3 behind a tail     high      The pass replays when the      th_pipeline model passes. The
that completed after P1 and is never             tail it saw has completed      RTL does this in th_hazard
woken                                            by P3
A pass parks after its resource's      high      The pass re-checks at P3 and   th_pipeline model passes. The
wake-up has already gone, and waits              replays if the resource was    RTL replays a pass whose
forever                                          released since P1              resource freed in its window
Waiters behind a write-back entry      high      The write-back entry takes     th_pipeline model passes. The
hold no record, so the line's SF way             its line's way record from     RTL does this in th_hazard,
is chosen as a victim while in use               its first waiter and passes    and model_wb_waiter and
                                                 the record on                  wb_way_record pass
Ingress takes the last free tracker    medium    The P2 decision is given the   th_pipeline model passes, and
between P2 and P3, leaving none for              victim tracker from an         the RTL takes the tracker at P3
the SF victim                                    internal slot that ingress     from the slot (finding C1).
                                                 cannot take, and th_tracker    th_pipeline_four_lines
                                                 takes it at P3                 deadlocks (README known
                                                                                issue 7)
=====================================  ========  =============================  ==============================

4. Specification Faults Found in Simulation
===========================================

The random tests found the specification faults in the following table. Each
was fixed in the specification and the RTL, and a directed test reproduces it.

=====================================  ========  =============================  ==============================
Failing case                           Severity  Fix                            Coverage
=====================================  ========  =============================  ==============================
A sharer's WriteEvictFull allocates a  high      A copy-back allocates only     flow_evict_sharer_of_owner
clean SLC copy of data that the SD               when the SF records no owner   (fails without the fix).
owner has not written back. A later              other than the requester       Found by random_wide seed 17
MakeInvalid drops the owner's copy,              (interface section 4.8)        on the coverage build, whose
and the SLC then holds a clean line                                             initial state differs
that differs from memory
=====================================  ========  =============================  ==============================

5. Review of the Transaction ID Fields
======================================

The interface and microarchitecture specifications were reviewed again after
slice-bound downstream requests began to name their issuer in ReturnTxnID and
every snoop its request in FwdNID and FwdTxnID. The review worked cases at
both sizes from the requirements and the two specifications alone. Its
findings are given in the following table. Severity is as in section 1, and
low when a value cannot be decided from the specification but no data or
bookkeeping is lost. The coverage column gives the tests that exist, with
their result on this RTL.

====  ==============================  ========  ==============================  ==============================
ID    Failing case                    Severity  Fix                             Coverage
====  ==============================  ========  ==============================  ==============================
R31   Cluster 1 holds line L SC and   high      Specification. A unique read    mru_sc_owner_sd_dct (both
      cluster 2 holds it SD. With               ends in the state of its grant  builds) and
      DCT, cluster 2 forwards                   (UD for Resp UC_PD) and takes   mru_sc_owner_sd_nodct
      CompData UC_PD to cluster 1's             the CompData bytes, except a    (reduced) pass
      MakeReadUnique, and without               MakeReadUnique requester that
      DCT the slice grants UD. The              still holds its copy SD or UD,
      interface had cluster 1 end in            which keeps its own bytes and
      UC with its own bytes, so a               ends in UD (interface section
      silent drop or WriteEvictFull             4.2). The RTL already grants
      would lose cluster 2's dirty              UC_PD when dirty data is
      bytes                                     passed, and the cluster model
                                                takes its state from the grant
R32   A set/way clean of a dirty way  medium    The write-back entry of a       maint_clean and
      sends WriteNoSnpFull with                 set/way clean is named as an    maint_clean_invalidate (both
      ReturnTxnID 0xC0 + e, which               issuer of 0xC0 + e (interface   builds) and maint_busy_wb
      the interface reserved for                section 2.9), a set/way         check that the write is one
      SLC victims. Internal                     command takes no tracker        WriteNoSnpFull with QoS 0xF,
      trackers were said to serve               (section 7.1) and the           ReturnNID H and ReturnTxnID in
      maintenance, and no section               write-back is named in section  0xC0 to 0xC0 + WB_ENTRIES - 1.
      said what a clean sends                   8                               Pass
      downstream
R33   BUSY cleared at the pass that   medium    RTL. th_mem follows the         maint_busy_wb (both builds)
      commits a set/way clean,                  command's write-back to the     holds the Comp of each
      while the write-back could                end of its downstream entry,    write-back 400 cycles after
      still wait about 120 cycles               and th_trk_maint finishes the   its data, and every poll
      for a downstream entry.                   command there. BUSY clears and  before the Comp must read BUSY
      Software that sees BUSY clear             IRQ_STATUS.MAINT is set within  set and no MAINT interrupt.
      and then resets the slice                 8 cycles after the              mem and mem_full check the
      loses up to WB_ENTRIES lines              subordinate's Comp and the      completion report cycle by
                                                data. The BUSY bound grows by   cycle. Pass
                                                320 cycles (interface section
                                                8, microarchitecture 2.6)
R34   RetryAck and PCrdGrant have no  medium    Rows for both in the field      retry and every test that
      tracker, but the field table              table of interface section      retries: the cluster model
      gave every slice response the             2.9, with DBID 0, RespErr OK    checks these fields on every
      tracker as DBID, and no                   and Resp I, as the RTL sends    RetryAck and PCrdGrant. Pass
      section gave their DBID, Resp
      or RespErr
R35   A set/way command that finds    high      No fix in this release,         maint_hold_other_line passes
      its way locked holds new                  because th_ingress is being     on both builds: BUSY clear 233
      requests to that line at the              laid out. The wait is stated    (reduced) and 200 (full)
      head of the request receive               in interface section 6.2, and   cycles after GO (bound 2,320),
      buffer. An SLC hit to another             the bounds of sections 7.3 and  and an SLC hit to another line
      line queued behind one of                 9.1 are said not to cover it.   queued behind a held request
      them waits out the hold,                  README known issue 4 gives the  to the line got its CompData
      about 400 cycles behind two               exposure                        176 and 144 cycles after its
      WriteUniquePtl misses on the                                              request, 211 and 181 after GO
      line and up to 200 (C + 4)                                                (bound 2,160, the 160-cycle
      cycles for C clusters on it,                                              hit bound not applied).
      past the 160-cycle hit bound                                              maint_hold_pool_full (reduced)
      and the retry bounds                                                      passes: the command met a
                                                                                locked way with all 16
                                                                                write-back entries taken, and
                                                                                BUSY cleared 376 cycles after
                                                                                GO (bound 1,520)
R36   The write-back ReturnTxnIDs     low       Interface section 2.9 gives     maint_clean,
      end at 0xC0 + WB_ENTRIES - 1,             WB_ENTRIES, 32 in the full      maint_clean_invalidate and
      but the interface did not                 build and 16 in the reduced     maint_busy_wb on the reduced
      give WB_ENTRIES, so a checker             build                           build, and mem at 16 entries,
      of the reduced build could                                                check the range. Pass
      not reject 0xD0 to 0xDF
R37   FwdNID and FwdTxnID were said   low       The pair gives the request      r37_snoop_txn_ids (reduced)
      to name the transaction, but              that started the flow, and the  passes. Two back-invalidations
      two back-invalidations both               snoop's TxnID identifies the    in flight at once (cycles 477
      carry the slice and 0, and a              transaction (interface section  to 800 and 519 to 846), both
      stash snoop after Comp can                2.9)                            with FwdNID 32 (the slice) and
      carry the pair of a later                                                 FwdTxnID 0, used TxnIDs 0 and
      request that reuses the TxnID                                             1, and each victim's write
                                                                                down named its own tracker. A
                                                                                stash snoop after Comp (TxnID
                                                                                1e) and the snoop of the
                                                                                requester's next request on
                                                                                the same TxnID (1f) both
                                                                                carried FwdNID 12 and FwdTxnID
                                                                                00, and every answer matched
                                                                                its snoop by TxnID
R38   A back-invalidation snoop sent  low       Microarchitecture section 4.2   bi_conflict and every test
      at P3 had no stated source                states that a victim command    with back-invalidations: the
      for its FwdNID, FwdTxnID and              writes the slice's node ID, 0   sequence checker fails a slice
      QoS, and the P3 decision                  and 0xF, sent at P3 or          flow snoop with another
      holds the triggering                      deferred, as th_trk_decide      FwdTxnID or QoS, and a snoop
      request's                                 does                            that names no open request on
                                                                                its line. Pass
R39   The stage budget counted a      low       Microarchitecture sections 5    Synthesis of th_hazard alone
      128-entry CAM, while                      and 6 give 160 entries (48      at the full size
      th_hazard compares 160                    reduced) compared at P1 and at  (microarchitecture section 6):
      entries at the full size, at              the P2 victim port              every path into a flip-flop,
      P1 and at the P2 victim port                                              P1 included, has +379.1 ps or
                                                                                more. A port-to-port path of
                                                                                P3 fails by 68.0 ps at the
                                                                                unit budgets
R40   "Owner" meant the SF owner,     low       The ReturnTxnID value is        None (a change of wording)
      the issuer of a slice-bound               called the issuer (interface
      downstream request and the                sections 2.1 and 2.9), and
      holder of a hazard chain, so              microarchitecture section 5
      "the owner when ReturnNID is              says that its owner is the
      the slice" could be read as               entry that holds the line
      the SF owner's node
R41   The subordinate latency was     low       Interface section 9.2 states    r41_sub_write_timing (reduced,
      drawn to a write's first                  the model: DBIDResp 2 to 6      +SUB_WRITE_LATENCY) passes:
      response, which is DBIDResp               cycles after the request, and   872 writes (400 DWT) with
      and comes before the data, so             the drawn latency from the      DBIDResp 2 to 6 cycles after
      the model could not be built              data to Comp                    the request and Comp 60 to 120
      as written, and write-back                                                cycles after the data at the
      entries would live 60 to 120                                              subordinate ports, and 472
      cycles rather than about 20                                               write-back entries 13 to 25
                                                                                cycles (mean 17.6) from the
                                                                                write to its data. The
                                                                                subordinate model draws these
                                                                                windows a cycle early under
                                                                                +SUB_WRITE_LATENCY, because
                                                                                its outputs are registered.
                                                                                The make perf workloads were
                                                                                not run on this change
====  ==============================  ========  ==============================  ==============================

6. Review of the Copy-Back, Acceptance and Pipeline Rules
=========================================================

The copy-back allocation rule, the acceptance rule of R30 and the tracker
pipeline changes (the register on the ingress head and the victim tracker
taken at P3) were reviewed from the requirements and the plan, and each case
was then traced in the RTL. The findings are given in the following table.
The review also asked how the subordinate's write latency is measured and
what WriteBackFullCleanSh from a non-owner does, which interface sections
9.2, 4.9 and 5 now settle. Findings C8 and C9 came later from the pipeline
model (``doc/protocol_model.rst`` section 6).

====  =====================================  ========  =============================  ==============================
ID    Failing case                           Severity  Fix or reason for none         Coverage
====  =====================================  ========  =============================  ==============================
C1    SF misses into full sets arrive back   high      RTL unchanged. A reserved      model_park_unused passes (a
      to back. The pass behind a taking                tracker that its pass does     woken pass hands its tracker
      pass parks on trackers and the later             not use is loaded with no      back, and no tracker is busy
      passes park behind it, so victim                 steps and freed to the next    on the idle slice).
      flows wait for frees one by one. A               parked pass or th_ingress,     model_bi_serial passes: 20
      woken pass that no longer needs its              so none is lost and no pass    SLC hits sent together into
      reserved tracker could lose it or                waits forever                  full sets, up to 17 passes
      leave the list waiting                           (microarchitecture 2.4). Any   parked, longest hit 91 cycles
                                                       free in the slice wakes the    against 160, no retry. The
                                                       list, so the parked passes     Murphi pipeline model
                                                       follow the request trackers    takes the victim tracker at
                                                       of the hits ahead of them.     P3 and models the list. Its
                                                       Interface 7.2 and 7.3 now      four-line configuration
                                                       state that such a tracker      deadlocks (README known
                                                       stays busy for its class       issue 7)
C2    A set/way command that finds its way   high      Not changed. The hold is       maint_hold_other_line and
      locked holds the ingress head for                listed among the README's      maint_hold_pool_full pass,
      up to 200 cycles per transaction on              known issues                   with the figures of R35
      the line, so an SLC hit queued
      behind it misses 160 cycles and a
      re-send misses the retry bounds
C3    A new request at the head that must    medium    RTL unchanged. Interface 7.3   c3_grant_run (full,
      be retried waits while PCrdGrants                now gives the re-send term as  +SUB_WRITE_LATENCY) is listed
      fill the response register, so a                 12 + 2G cycles for a run of G  xfail. Every class met its
      re-send behind it waits for the                  grants, so the class-3 figure  bound (longest waits to
      whole grant run, not 20 cycles                   holds for runs of at most 14   acceptance 129, 123, 119 and
                                                       grants only. A directed        120 cycles for classes 0 to
                                                       attempt under the conditions   3), but the longest grant run
                                                       of 9.2 retried no class-3      built was 9 grants and a
                                                       request, because the receive   class-3 re-send met at most 8,
                                                       link took about 0.66 request   so no run of more than 14 was
                                                       flits per cycle and the pool   shown
                                                       did not fill within H, so no
                                                       case above 200 cycles was
                                                       built
C4    The collision table answers every new  medium    Interface 6.2 now leaves the   ingress, ingress_full and
      request with RetryAck while retries              choice free while a retry is   ingress_due_grant (unit tests)
      wait, which contradicts the                      ungranted and lists what is    pass
      acceptance rule of interface 7.2,                checked, and 7.2 and 7.3 name
      and 7.3 leaves out the internal                  the frees taken by internal
      frees                                            flows
C5    The latency tables put P0 one cycle    low       Microarchitecture 3.9 and 6    slc_hit_latency (14 cycles)
      early, so they show a cycle of slack             recomputed with P0 in cycle    and dct_latency (8 cycles)
      that the 14 and 8-cycle targets do               3, and the throughput figure   pass
      not have, and rate 128 trackers                  taken from the 112 trackers
      where requests use 112                           of the ingress pool
C6    The targets name no build. In the      low       Interface 9.1 and 7.3 state    none
      reduced build the class-3 and convoy             the full build, and the
      arithmetic of 7.3 fails                          reduced build is for layout
C7    The owner condition for allocation is  low       RTL unchanged, it already did  c7_copy_back_owner (reduced)
      not stated for the combined copy-back            both. Interface 4.8 and 4.9    passes. A sharer's
      forms, and removing the owner from               now state them                 WriteBackFullCleanInv under an
      the SF does not say that the owner                                              SD owner allocates nothing
      field is cleared                                                                (the next ReadShared is served
                                                                                      by DMT, unsnooped). After the
                                                                                      owner's WriteBackFullCleanSh
                                                                                      or WriteBackFull the next
                                                                                      ReadShared is an unsnooped SLC
                                                                                      hit and a ReadUnique snoops
                                                                                      only the sharers
C8    A woken pass keeps its reserved        high      A pass that links behind its   th_pipeline_four_lines failed
      tracker while it waits behind its                line now hands its             with a deadlock and passes
      line. The owner ahead of it then                 reservation back at that P3,   with the change (4,990,730
      needs a victim tracker, parks on                 as a commit without a victim   states). pipe_reserved_owner
      trackers, and nothing frees                      does (th_trk_table,            (reduced) stopped nine reads
                                                       microarchitecture 2.4)         of one line on the RTL before
                                                                                      the change, with the owner
                                                                                      parked on trackers and six
                                                                                      waiters holding reserved
                                                                                      trackers, and completes with
                                                                                      it
C9    Section 2.4 does not say that a pass   medium    The pipeline model and the     The pipeline model without the
      that decides at P2 to park on                    RTL re-check at P3, as for     re-check fails an invariant.
      trackers re-checks at P3. Without it,            the other resources, and       No RTL test (verification
      two trackers that free before its P3             microarchitecture 2.4 now      section 8)
      go to th_ingress and the pass parks              says so
      with nothing left to free it
====  =====================================  ========  =============================  ==============================

7. Faults Found at the Ports
============================

Verification against the interface specification and the requirements found
the faults in the following table. Each was fixed at its cause in the RTL,
the specification now states the repaired rule, and the listed test fails
without the fix unless the coverage says otherwise.

====  =====================================  ========  =============================  ==============================
ID    Failing case                           Severity  Fix or reason for none         Coverage
====  =====================================  ========  =============================  ==============================
F1    More retries than the retry store      high      Retries that find their class  retry_store_overflow, 32 and
      holds, with every memory read held:              queue full are counted per     16 open per cluster (reduced),
      the head of rx_req waits for store               class and cluster and moved    hangs before the fix; ingress
      room, and every pool tracker is held             to the queue as room appears   unit test phase overflow
      for a grant whose re-send waits                  (interface 7.2), so the head
      behind it                                        never waits for room
F2    A tx_snp partner that never lets two   high      A multicast snoop is sent      snp_one_credit (reduced),
      credits build up stops every                     with any credit held, and a    hangs before the fix; snoop
      multicast snoop                                  forwarding snoop still goes    unit test one-credit phase
                                                       first
F3    A copy-back CleanSh or CleanShPerSep   high      When the SF no longer lists R  cb_cmo_lost_owner, six cases
      form whose line was taken by another             or names another owner, the    (reduced); trk_decide unit
      cluster in flight sends CompCMO or               maintenance part snoops the    test, 240 passes
      Persist while that cluster holds the             others as CleanShared would
      data dirty                                       and writes their dirty data
                                                       first (interface 4.9)
F4    Write data to DBID 0xFF from nodes 48  medium    Inbound data and responses     dat_refused_sub_node (reduced)
      to 57 is steered to the downstream               are steered by TxnID first
      table by SrcID and fires an assertion            (interface 2.9), and a flit
                                                       that names no sink is dropped
                                                       and logged
F5    A request with Size 6 and a nonzero    medium    Size 6 needs Addr[5:0] = 0     malformed_size6_offset, 51
      offset is served                                 for every opcode               opcodes (reduced); ingress
                                                                                      unit test phase size_six
F6    A refused or malformed                 medium    WriteEvictOrEvict owes no      malformed_weoe (reduced);
      WriteEvictOrEvict is answered                    data and is answered Comp      ingress unit test phase
      CompDBIDResp, and the responder waits                                           evict_or_evict
      1,024 cycles for data that is never
      owed
F7    RespSepData leaves before its          medium    th_mem reports each request    rsp_sep_after_sep_read
      ReadNoSnpSep while tx_req has no                 as it leaves on tx_req, and    (reduced), 120 of 144 early
      credit                                           the late response waits for    before the fix; mem unit test
                                                       that report
F8    The error responder's data time-out    medium    The count starts when the      err_timeout_from_send
      starts before its CompDBIDResp leaves            response is taken for tx_rsp   (reduced); ingress unit test
      on tx_rsp                                        (interface 3.1)                phase responder_timer
F9    A class-3 retry at the start of a      medium    Not reproduced. Interface 7.3  c3_mix_start (full), 123
      retry mix is reported to wait 234 to             states that the class-3 bound  cycles on seed 690; three of
      292 cycles behind new requests queued            cannot be shown while rx_req   13 seeds retried a class-3
      in the request mesh                              is the bottleneck              request
F10   The path from the reset port to the    medium    One port register and one      reset_release (both builds)
      flops of every unit was timed nowhere            reset flop per unit            and the reset_pipe unit test.
                                                       (th_reset_pipe), handshake     No layout of the slice places
                                                       outputs gated, and the         the copies
                                                       estimate excludes only each
                                                       copy's fan-out into its unit
====  =====================================  ========  =============================  ==============================

8. Review of the Retry Overflow, Lost Copy-Backs and Reset Pipeline
===================================================================

The retry overflow, the maintenance part of copy-backs that lost their line
and the reset pipeline were reviewed from the requirements and the
specification alone. The findings are given in the following table.

====  =====================================  ========  =============================  ==============================
ID    Failing case                           Severity  Fix or reason for none         Coverage
====  =====================================  ========  =============================  ==============================
P1    SF misses keep every internal tracker  medium    Not changed. Interface 7.3     none
      busy, so freed class-3 trackers go to            lists the case among those
      back-invalidations and a class-3                 where the bounds cannot be
      retry is granted after more than 160             shown
      cycles
P2    A class-0 retry aged at 600 cycles     medium    Not closed. The default age    c3_grant_run (full) has not
      meets 143 grants and a run of 143                limit is now 400, but with     built a run of more than 12
      grants that each wait a cycle for the            the class-3 floor of 32 and    grants. perf_retry_convoy
      response register, 1,538 cycles in               the corrections of Q3 to Q5    measures the convoy (README)
      all                                              interface 7.3 gives up to
                                                       1,822 cycles (README known
                                                       issue 5)
P3    A cluster that re-sends its newest     medium    Section 5 and 4.13 now         The cluster model re-sends its
      retried request on each grant leaves             require the oldest retried     oldest. No checker watches the
      the oldest waiting without bound                 request of the granted class   choice
P4    Two overflow retries are moved in      low       Section 7.2 now states that    retry_store_overflow checks
      round-robin order, not RetryAck                  retries that passed through    grant order only for retries
      order, and are then granted against              overflow are granted in the    that were queued directly
      the stated order while no retry is in            order they were moved
      overflow
P5    Grant rule 2 names the highest class   low       Rule 2 now names the highest   p5_overflow_no_head (reduced)
      with an ungranted retry when that                class with a queued retry,     grants class 0 while class 3
      class's retries are all in overflow              which is what the design does  waits only in overflow, and
      and it has no queue head                                                        never while it has a queued
                                                                                      retry
P6    A UD owner answers SnpCleanShared      high      Section 2.4 now requires a UD  The sequence checker rejects
      with SnpResp UC and keeps its dirty              or SD snoopee to answer        SnpResp to SnpCleanShared from
      data, so Persist is sent for a line              SnpCleanShared with data. The  a cluster it has seen take the
      whose data is not persistent                     cluster model does so          line dirty. No test makes a
                                                                                      cluster break the rule
P7    The interface merges R's enabled       low       Both documents now state that  cb_cmo_lost_bytes (reduced):
      bytes over the snoop data, while the             R's bytes are merged in the    SC data with every byte from
      microarchitecture says R's data is               line buffer and written only   an SF sharer under another
      dropped                                          with dirty snoop data          owner completes the owner's
                                                                                      SnpRespDataPtl into one
                                                                                      WriteNoSnpFull, and causes
                                                                                      no write under a clean owner
P8    Section 6.2 says a copy-back that      low       Both collision rows of 6.2     none (wording only)
      goes first leaves R out of the SF,               now name the forms
      which WriteCleanFull forms do not
P9    A credit held through reset and a new  medium    The unit receives one credit   reset_pipe unit test compares
      credit arrive in one cycle                       and the hold keeps the other,  credits given and taken over
                                                       so none is lost. Section 1.1   2,000 pulses
                                                       states the rule
P10   A credit held during cycles 0 and 1    medium    The hold is cleared at every   reset_pipe unit test, credits
      survives a second reset pulse                    edge that samples i_rst_n      given and taken compared after
                                                       low. Section 1.1 states it     each of 2,000 pulses
P11   o_irq stays high for two cycles after  medium    o_irq is gated like the        err_reset_mid (both builds)
      i_rst_n falls, because th_regs takes             handshake outputs              checks o_irq in every reset
      its reset from the pipeline                                                     cycle
P12   The reset copies are timed only from   low       Not changed. The README says   none (README known issue 3)
      each unit's side, and no layout                  which reset paths are timed
      places them                                      where
====  =====================================  ========  =============================  ==============================

9. Review of the Class-3 Reservation and Admission Change
=========================================================

The class-3 floor of NUM_TRACKERS / 4, the default RETRY_AGE of 400 cycles
and the acceptance of a request inside its own reservation past the retries
of other classes were reviewed from interface sections 4.13, 7.1 to 7.3 and
9.1 to 9.3 and microarchitecture section 2.5 alone. Resets in mid-operation,
retries in overflow, grants held by a busy response register and the margins
with the reservations programmed above the pool were worked through without
a fault, and the sums 1,355, 1,498 and 172 follow from their terms. The
findings are given in the following table, with severity as in section 1.

====  ====================================================  ========  ======================  ======================
ID    Failing case                                          Severity  Fix or reason for none  Coverage
====  ====================================================  ========  ======================  ======================
Q1    A cluster's next class-3 request can reach the slice  high      Not changed. Interface  c3_behind_own_write
      while the tracker of its last one still counts for              7.3 now lists the case  builds the write case
      class 3. Take the full build at the floors under the            among those in which a  (retried, accepted 35
      wide-set mix with the QoS mix of section 9.3.                   class-3 request is      cycles after its
      Classes 0 to 2 hold their 24 reserved and all 56                retried                 RetryAck). The
      shared trackers and have retries waiting. Class 3                                       ReadShared case is
      holds 32 trackers, one of them cluster 5's                                              not built (README
      WriteUniqueFull (ExpCompAck 0, no snoops, line not                                      known issue 14)
      in the SLC). In cycle 0 the CompDBIDResp leaves on
      tx_rsp. In cycle 2 cluster 5 sends its data, and the
      request is complete at the cluster. In cycle 3
      cluster 5 sends a new class-3 request, which the mix
      allows. The flit is valid on rx_req in cycle 5 and
      decided in cycle 6. The old tracker still waits for
      the data, its WriteNoSnpFull and S's DBIDResp 2 to 6
      cycles after it (section 4.5), so class 3 still
      holds 32. The request is not below its reservation
      and its class room is the shared room of 0, so it is
      retried. A ReadShared whose CompAck and next request
      leave together does the same when rx_req delivers in
      2 cycles and rx_rsp in 4. The retry is granted when
      the old tracker frees, and its re-send then takes
      R = 4 + 2F + 2G, which alone reaches 200 cycles with
      F = 98 flits ahead. Section 7.3 lists neither case
      and says that class-3 requests are not retried while
      rx_req is the bottleneck.
Q2    The pool margin retries a class-3 request inside its  medium    The pool margin now     tb_th_ingress models
      reservation while many trackers are free. Take the              applies only while the  the rule in its random
      full build at the floors. Classes 0 to 2 hold their             reservations add up to  phases and holds a
      24 reserved and the 56 shared trackers and have                 more than the pool      request at four pool
      retries waiting. Class 3 holds 29 and has no retry,             (th_ingress_pool flags  places with the
      so 109 requests hold trackers and the pool room is              it)                     reservations above the
      3. Internal flows and the two internal slots hold 4                                     pool. No directed case
      trackers, so the spare count is 15. In cycle t a                                        at the floors
      class-1 tracker in the shared part frees, so classes
      0 and 2 may take one, the pool room is 4 and the
      spare count 16. In cycle t + 1 a class-3 request at
      the head is inside its reservation, but a waiting
      class may take a tracker and the pool room is not
      above four, so the first case fails. Its class room
      is 3 + 1 = 4, so the second case fails too, and it
      is retried. While the reservations fit in the pool,
      the pool room is at least the waiting class's room
      plus class 3's own room (4 = 1 + 3), so the take
      could not have cost the grant its place. Section 7.3
      places the class-3 window only where four or fewer
      trackers are free.
Q3    Sections 7.2 and 7.3 count at most 144 waiting        high      Interface 7.2 and 7.3   none (arithmetic)
      retries (256 less the pool), which assumes that                 now count 176 - c3
      every pool tracker holds a request. The 32 trackers             waiting retries (236
      kept for class 3 hold only class-3 requests. Take               reduced)
      the full build under any retry workload of section
      9.3 with every cluster holding 8 requests. With c3
      class-3 requests in trackers, classes 0 to 2 hold at
      most 8 + 8 + 8 + 56 = 80, so 176 - c3 requests can
      wait as retries. At c3 = 30 a class-0 retry has 145
      older retries ahead of it, and the steps of 7.3 give
      400 + 800 + 12 + 2 x 145 = 1,502 cycles. At c3 = 0
      it has 175 ahead, which take ceil(175 / 31) = 6
      windows, and the wait is 400 + 960 + 12 + 2 x
      175 = 1,722 cycles, or 1,547 with the grants in
      consecutive cycles. The reduced build's figure of
      228 becomes 236, which the retry store still holds.
Q4    The windows of 7.3 let every tracker outside the      high      Interface 7.3 now       none (arithmetic)
      convoy free once in each H, but a tracker given to a            counts windows of H +
      grant is held for the re-send before its flow                   16 cycles
      starts. Take the case of 7.3 with 31 such trackers
      of class 0's 64. In cycle 0 tracker A frees and is
      granted to an older aged retry. Its re-send is
      accepted in cycle 12 (R = 12, no run), and its flow
      holds A up to cycle 172. Every one of the 31 can do
      the same, so the 143 grants ahead take 5 windows of
      172 cycles. The wait is 400 + 860 + 298 = 1,558
      cycles with every grant waiting a cycle for a
      tracker's response (1,415 with consecutive grants).
      A grant followed by a run adds 2 cycles a grant to
      its window. The class-3 sentence that every busy
      class-3 tracker frees within H has the same gap for
      a tracker held for a class-3 re-send.
Q5    R is counted from the grant, but its 12 cycles cover  medium    R is now 16 + 2G, and   The cluster model
      only the re-send's own trip. In cycle g the                     section 9.2 states      re-sends on the
      PCrdGrant is loaded. It crosses the response mesh in            that a cluster          grant's arrival
      up to 4 cycles (section 9.2) and reaches the cluster            re-sends as soon as
      by cycle g + 5. With no delay at the cluster the                the grant arrives. The
      re-send then needs the 12 cycles of 7.3 and is                  run limit for class 3
      accepted in cycle g + 17, so R is at least 16 + 2G.             is 12 grants
      The 1,498-cycle figure becomes 1,502 and the class-3
      figure 176, which lowers the run limit of C3 from 14
      grants to 12. Section 5 sets no time within which a
      cluster must re-send after a PCrdGrant, so R has no
      bound from the stated rules.
Q6    The acceptance without margins rests on a flag of     medium    Not changed. Interface  ingress_pass_grant
      the cycle before and cannot see a free in its own               7.3 now states the      unit test at both
      cycle. Take the full build at the floors. In the                case                    sizes: the grant waits
      cycle before t classes 0 to 2 each hold their                                           for the next free
      reservation, the shared part is full and every one                                      outside the internal
      of them has retries waiting, so no waiting class may                                    slots, placed 101
      take a tracker. Class 3 holds 20 and has no retry.                                      cycles after the pass,
      Internal flows hold every free tracker except the                                       and follows it by 3
      fresh candidate, and one internal slot is empty                                         cycles
      because a back-invalidation has just taken it. In
      cycle t a class-3 request is accepted without the
      margins and takes the fresh candidate. In the same
      cycle a class-1 tracker in the shared part frees,
      which gives class 0 a place, and the freed tracker
      refills the empty internal slot. In cycle t + 1
      class 0 may take and its aged head is chosen, but no
      tracker is left for the grant. Without the
      acceptance the grant would have had the fresh
      candidate. It now waits for the next free that
      internal flows do not take, up to H. This
      contradicts 7.3, which says that new requests take
      no tracker a due grant could use, and
      microarchitecture 2.5, which says that no grant can
      follow an acceptance made without the margins.
Q7    The cost of the 32-tracker floor to classes 0 to 2    low       The README lists the    make perf
      is stated nowhere a user reads it. A class-0                    cost (known issue 15),  (perf_retry_wide,
      workload can now hold 8 + 56 = 64 trackers instead              and verification.rst    perf_retry_hot)
      of 80. The memory-bound mix of 9.3 is all class 0,              gives the new shares
      and each of its requests holds a tracker for the
      subordinate latency (mean 90 cycles) with the
      pipeline and the mesh, about 110 cycles in
      microarchitecture section 6. Its tracker limit is
      then 64 / 110 = 0.58 lines per cycle, below the
      Little's-law bound of 0.71 that 9.3 reports beside
      it, where 80 trackers gave 0.73. Microarchitecture
      section 6 still credits requests with all 112 pool
      trackers (1.02 transactions per cycle), and
      verification.rst still gives class 0 80 trackers (8
      and 72) in the full build and 20 of 28 in the
      reduced build, which are now 64 and 16.
Q8    Section 7.3 computes its bounds with every            low       Interface 7.3 now says  none (arithmetic)
      reservation at its floor, but neither 7.3 nor the               that its figures take
      QOS_RESERVE row says so. With                                   every reservation at
      QOS_RESERVE.CLASS1 = 12, 52 trackers are shared and             its floor and grow
      class 0 may use 60, so 60 - 33 = 27 free in each                above it
      window. The 143 grants ahead take ceil(143 / 27) = 6
      windows and the wait is 400 + 960 + 155 = 1,515 or
      400 + 960 + 298 = 1,658 cycles. With
      QOS_RESERVE.CLASS0 = 80 the reservations add up to
      128 and nothing is shared. Classes 0 to 2 can then
      fill 96 trackers, and under the QoS mix the 17th
      class-3 request is retried with class 3 at 16 of its
      32, because the pool is full.
Q9    Section 7.1 says that the class-3 floor is one        low       Section 7.1 now says    none (wording)
      tracker for each of the 32 clusters, but its table              that the one tracker
      gives 8 in the reduced build, which serves clusters             per cluster holds in
      0 to 31 as well. A checker built from the sentence              the full build
      expects 32 there, more than the 22 trackers that the
      reduced pool leaves beside the other floors. The
      floor is NUM_TRACKERS / 4 in both builds.
Q10   The class-3 paragraph of 7.3 retries class-3          low       Section 7.3 now gives   none (wording)
      requests in three cases: the window in which another            the three retry cases
      class may take one of four or fewer free trackers,              once and refers to
      internal flows holding the free trackers, and a                 them
      class-3 tracker handed to a back-invalidation. The
      paragraph on where the bound cannot be shown then
      says that while rx_req is the bottleneck class-3
      requests are not retried unless internal flows hold
      the free trackers. A class-3 request retried in the
      first window at the start of a mix from idle
      contradicts it, and its re-send meets
      R = 4 + 2F + 2G.
====  ====================================================  ========  ======================  ======================
