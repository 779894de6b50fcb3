==============
Protocol Model
==============

1. Models
=========

The coherence protocol and the main pipeline are checked in Murphi with
rumur. Two models are kept in
``dv/murphi/``. The message model is run in eight configurations and the
pipeline model in four:

* ``th_protocol.m`` is a message-level model of two clusters, the snoop
  filter, the SLC, one write-back entry, the home's per-line chains, the
  trackers and the retry credits. A pipeline pass is one atomic step.
* ``th_pipeline.m`` is a cycle model of the P0 to P3 window with the tag
  bank and its write buffer, the same-set interlock, the hazard table with
  owner and waiter chains, the way records, locked-way masks, SF victim
  choice, the internal tracker slot, the list of passes parked on trackers
  with its reserved trackers, parking and wake-up on the write-back entry
  and on SF ways, and the replay FIFO. Tracker plans are abstract and end at
  any time.

``dv/murphi/run_models.sh`` writes the other configurations of each model by
changing its configuration constants, generates C with rumur, compiles it
with ``cc -O2 -mcx16 -pthread``, and runs each verifier under a time limit
of 300 s. It exits non-zero if any model fails to build, reports an error or
does not finish. ``make model`` calls it as
``dv/murphi/run_models.sh build/model``, and ``MODEL_ONLY`` names one model
to run alone.

1.1 Message model
-----------------

Each cluster holds every line in UC, UD, SC, SD or I, evicts clean lines
silently, and copies back dirty lines. It answers every snoop from its
current state, whatever it has outstanding on that line, and a dirty owner
may decline a forwarding snoop and return the line as SnpRespData instead.
A copy-back from a cluster that has lost the line sends CopyBackWrData with
state I and no data.

The home runs one atomic pass per request. The pass reads the SF entry and
the SLC way, decides the plan and writes the final SF and SLC state. A
request to a line with a hazard entry links behind the chain. When the owner
frees, the first waiter becomes owner and passes again. A pass that needs a
resource that is not free (an unlocked SF way, a tracker for an SF victim,
the write-back entry for a dirty SLC victim) waits without writing state.

The snoop filter has a single entry and the SLC a single way, so a request to
the second line always takes the first line's entry and way as victims. The
SF entry holds presence and owner, where the owner is the cluster that may
hold the line unique or dirty. The write-back entry holds its line in the
hazard table until its memory write is done.

Data is held as its age, which is 0 for the last serialized write of its
line and 1 for any older value. Each write ages every other copy of its line
in the clusters, the SLC, memory, the write-back entry and CompData in
flight. A third value marks bytes left in an SLC way by its previous
occupant. Every read checks that it returns age 0. States that differ only
in the value written are therefore one state, and a value two writes old is
never taken for the latest.

Each configuration of the message model issues ReadShared, stores and
WriteBackFull to line 0. The all configurations add ReadUnique, CleanUnique
and WriteUniqueFull together, and each other configuration adds one of them.
The retry configurations differ from the others in their trackers and in
the requests listed in the following table, which gives the sizes of the
message model.

===============================  ========================  ========================
Parameter                        Main, clean, write, all   Retry, retry clean,
                                                           retry write, retry all
===============================  ========================  ========================
Clusters                         2                         2
Lines                            2                         2
SF entries, SLC ways             1, 1                      1, 1
Trackers (internal)              3 (1)                     2 (1)
Write-back entries               1                         1
Outstanding requests, at most    2                         2
Further requests to line 0       ReadUnique, CleanUnique,  ReadUnique, CleanUnique,
                                 WriteUniqueFull, or all   WriteUniqueFull, or all
                                 three                     three
Target line reads allocate       no                        yes
WriteCleanFull, WriteEvictFull   no                        yes
===============================  ========================  ========================

A cluster holds at most one request per line, and at most two requests are
outstanding in all, so in the all configurations any two of the three
request types meet on line 0, in either order and with the third one in the
line's history. In th_protocol_all both requests can hold trackers, one
running its plan and the other waiting for the line. In
th_protocol_retry_all the second request is always retried, so it meets the
first as a retried or re-sent request.

Line 1 carries ReadShared only, and the requester drops its copy as it
arrives. This is enough to take line 0's SF entry and SLC way as victims at
any point, and it keeps the state count within the time limit. With one
ingress tracker the retry configurations retry every second request, and
the re-sent request uses the tracker that its PCrdGrant reserved.

A field that no later step reads is left undefined. In a tracker these are
the owner seen at the pass once every snoop has answered (at once for a
WriteUniqueFull, whose SnpMakeInvalid is answered without data), the SLC
way flag once every snoop has answered, the grant once no CompData is left
to send, the new-way flag unless copy-back data is still due, and the
requester once no CompAck, response or listed copy-back is outstanding.
Memory behind a dirty SLC way is left undefined unless a new way still
awaits its fill from memory, because the way is written back through the
write-back entry before memory is read again. rumur reports a read of an
undefined field as an error, so a field left undefined too early cannot go
unnoticed.

Two home steps are taken within the step that enables them. A victim
tracker sends its snoops in the pass that hands it the victim, unless the
write-back entry holds the victim line, and a fallback or deferred response
leaves with the last snoop answer. A later send would only delay a message
that is delivered in any order, and the locked line keeps its home value
meanwhile.

Messages to clusters travel in one slot per source, target and transaction
on each channel and are delivered in any order. Messages to the home take
effect when they are sent, because only their own tracker can observe them.

1.2 Pipeline model
------------------

A cycle advances P3, P2, P1 and P0 together. Requests arrive, tracker plans
end and the write-back entry drains between cycles, in any order, so every
arrival and release can fall between the P1 lookup and the P3 commit of a
pass in flight. P0 launches the ingress head or the replay FIFO head
whenever the interlock allows, and the choice between them is free.

Trackers follow microarchitecture sections 2.4 and 2.5. A request takes a
tracker free in th_ingress while fewer than NUM_TRACKERS minus
INTERNAL_TRACKERS trackers are counted against the requests. Internal
trackers are offered from a slot that th_ingress refills at the end of each
cycle from its free trackers and that requests never take, so a tracker
freed before a cycle is offered to P2 from the cycle after it. A pass whose SF
victim needs a tracker decides at P2 on the offered slot and takes it at
its P3. The pass one cycle behind a taking pass sees no slot, and a pass
that needs a victim while a pass is parked on trackers parks behind it even
when the slot is offered.

The list of passes parked on trackers is a FIFO. While it holds a pass,
each tracker that frees goes to the oldest one, enters the reserved state
and stays counted against the requests if it was counted before, and the
pass replays with it. A woken pass keeps the reservation through a wait
behind its line and a park on another resource, and uses it as the victim
tracker at a commit that takes a victim. A commit without a victim hands
it back: the reserved tracker is loaded with no line and no steps, and it
frees later like any tracker. A released write-back entry wakes every pass
parked on it, and so does the release of a way record, for the passes
parked on SF ways. The woken passes enter the replay FIFO in the order
they parked, and one that still finds nothing parks again. A woken pass
holds no claim on the write-back entry.

The specification offers internal trackers from two slots beside at least
two internal trackers, so the slots never hold a tracker that the requests
could use. The model has one internal tracker and therefore one slot
(``INTERNAL_SLOTS``), which keeps the same property.

The sizes of the pipeline model are listed in the following table.

==========================  ============  ============  ============  =============
Parameter                   Main          One-set       Four lines    Four trackers
==========================  ============  ============  ============  =============
Lines                       3             3             4             3
Lines in set 0              2             3             4             3
SF sets, ways per set       2, 2          1, 2          1, 2          1, 2
SLC sets, ways per set      2, 1          1, 1          1, 1          1, 1
Tag banks                   1             1             1             1
Trackers (internal)         3 (1)         3 (1)         3 (1)         4 (1)
Internal tracker slots      1             1             1             1
Write-back entries          1             1             1             1
Requests to lines 0 and 1   ReadAlloc,    ReadAlloc,    ReadAlloc,    ReadAlloc,
                            WriteUnique,  WriteUnique,  WriteUnique,  WriteUnique
                            CopyBack      CopyBack      CopyBack
Requests to line 2          Read          Read,         Read,         Read
                                          ReadAlloc     ReadAlloc
Requests to line 3          none          none          Read          none
==========================  ============  ============  ============  =============

In the main configuration lines 0 and 1 share set 0, and line 2 is alone in
set 1 on the same bank, so passes of both sets overlap and the write buffer
fills while the bank is read. In the one-set configuration all three lines
compete for the two SF ways of set 0, so SF victims and victims behind a
write-back entry occur there. Line 2 issues the plain reads that take an SF
way while the victim line keeps its SLC copy.

No pass parks on trackers, or even decides to, with three lines in set 0.
The slot is empty only after a victim tracker has taken the last free
tracker, and while that victim tracker runs, two requests and it hold all
three trackers. Its line has left the SF, and a pass that needs a victim
has its own line outside the SF too, so with three lines the set has a way
that needs no victim. The four-line configuration adds line 3, with plain
reads only, so that the set can hold two other lines while the victim
tracker runs, and passes park on trackers, are woken with a reserved
tracker and use or hand back the reservation there.

No pass parks on SF ways with three trackers either. Every way must be
locked by the record of another line, and records are held only by
requests and by a write-back entry that a request waits behind, so two
requests hold the locks while a third parks, and three trackers leave the
requests two. The four-tracker configuration is the one-set configuration
with a fourth tracker, so that three requests may hold trackers. Copy-backs
are left out and line 2 issues plain reads only, to keep it within the
time limit.

Fields that no later step reads are left undefined: every field of a
tracker that is free in th_ingress or in the slot, every field but the
count of a reserved tracker, the reserved tracker of a pass that holds
none, the wait reason of a tracker once it is woken, the lock masks of a
pass that does not allocate or that links, and the tags, tail and decision
fields that P3 does not use for the pass's action. rumur reports a read of
an undefined field as an error, so a field left undefined too early cannot
go unnoticed.

2. Results
==========

rumur is the Debian package ``rumur`` (version 2025.02.02), deadlock
detection is set to ``stuck``, and each verifier runs on the 8 hardware
threads of the shared 8-core machine. The load average from other builds is
given with the results, because the time grows with it.

The pipeline model was cut down from the sizes of its first version, which
had a fourth line in set 0 of the main configuration and all four request
types on every line of the one-set configuration. At those sizes it reached
9,739,840 and 5,585,711 states and took 605 s and 415 s under a load average
of 17 to 19, and 1,396 s and 584 s under 25 to 33. Its results at the
present sizes are given with those of the message model below.

The two configurations added with the list of passes parked on trackers
were also cut down, as given in the following table. Each size was run
once with the rumur options and compiler flags of ``make model``, the
four-line ones with deadlock detection off, because the deadlock of section
6.9 stops a run early. The load averages are the one- and five-minute
figures read at the end of each run.

===============================================  ==========  ========  ============
Size                                             States      Time (s)  Load average
===============================================  ==========  ========  ============
Four lines, lines 2 and 3 with ReadAlloc         9,819,846   219       21.15, 16.98
Four lines, line 2 only with ReadAlloc (kept)    5,102,886   107       24.02, 19.24
Four trackers, one-set requests                  11,602,882  332       21.59, 19.19
Four trackers, no CopyBack, line 2 plain reads   2,308,726   83        21.68, 19.87
(kept)
===============================================  ==========  ========  ============

The kept four-line size leaves ReadAlloc out of line 3, and the kept
four-tracker size leaves out CopyBack and the allocating reads of line 2
(section 4).

The message model first held every request type in one configuration.
At that size th_protocol reached 10,908,084 states in 318 s and the retry
configuration 10,230,628 states in 290 s, under a load average of 13 to 18,
so each configuration was limited to one of ReadUnique, CleanUnique and
WriteUniqueFull. The largest of those, th_protocol_write, then reached
5,166,952 states in 226 s and th_protocol 691,416 states.

rumur reports states and rules fired only. A profile under ``perf`` of the
th_protocol verifier at 153,382 states (see the table below) put about 30%
of its time in symmetry canonicalization and 20% in the invariants.
Exhaustive symmetry reduction found 684,556 states against the 691,416 of
the default heuristic, at five times the run time, so the clusters and
trackers were already reduced as far as scalarsets allow. The two lines are
not symmetric, because line 0 takes every request type and line 1 only
ReadShared. Every channel holds one message per source, target and
transaction, which is all the protocol has in flight, and a chain holds at
most one entry per tracker, so no queue bound was cut. The state space was
cut instead by the steps of section 1.1 and section 3 listed in the
following table, each keeping the steps above it. The all three column is
the configuration that became th_protocol_all, and the steps were run with
the rumur options and compiler flags of ``make model`` under load averages
of 27 to 50.

==============================================  ===========  =================  ==========
Step                                            th_protocol  th_protocol_write  All three
==============================================  ===========  =================  ==========
Before this cut                                     691,416          5,166,952  10,621,652
Data counted from the last write, modulo 2          345,744          2,583,476  not run
Requester left undefined                            345,744            not run  not run
Victim snoops in the pass, response with the        258,072            not run  not run
last snoop answer
Memory behind a dirty SLC way left undefined        183,752          1,376,752   2,865,262
Age held at 1 instead of counting modulo 2          153,382          1,138,458  not run
Owner of a WriteUniqueFull left undefined           not run          1,057,378   2,270,398
Clusters stop with nothing in flight                 92,350            599,876   1,292,959
==============================================  ===========  =================  ==========

The results at the present sizes are given in the following table. The
whole of ``dv/murphi/run_models.sh`` was run once, one model after another,
under ``nice -n 5`` and with a virtual memory limit of 3 GB (``ulimit -v``,
because rumur has no memory option). The load average, sampled every 10 s,
was 16.35 to 21.49 during the run, and the run took 397 s including the
generation and compilation of every verifier. The states and seconds are
those that the script printed. The row of th_pipeline_four_lines is from
a later run of that configuration alone (``MODEL_ONLY``), after the change
of section 6.9, with the other models of the script running beside it.

=========================  ===========  ===========  ========  ======
Model                      States       Rules fired  Time (s)  Result
=========================  ===========  ===========  ========  ======
th_protocol                     92,350      336,117  2         pass
th_protocol_clean               78,454      283,210  1         pass
th_protocol_write              599,876    2,438,434  11        pass
th_protocol_all              1,292,959    5,145,877  24        pass
th_protocol_retry              474,327    1,618,964  5         pass
th_protocol_retry_clean        589,941    2,040,897  6         pass
th_protocol_retry_write        453,496    1,558,629  4         pass
th_protocol_retry_all        1,627,418    5,651,033  20        pass
th_pipeline                    286,898      964,517  5         pass
th_pipeline_one_set            676,268    2,504,402  13        pass
th_pipeline_four_lines       4,990,730   20,172,002  134       pass
th_pipeline_four_trackers    2,308,726    8,951,229  58        pass
=========================  ===========  ===========  ========  ======

Before the change of section 6.9, th_pipeline_four_lines failed with the
deadlock described there, after 3,284,205 states in 64 s.

The four-line configuration has the least margin, at 134 s in the run
above. In an earlier run of the message model under a load
average of 33 to 40, th_protocol_all took 103 s alone and 148 s beside
th_protocol_retry_all, where it was given less than one core for its eight
threads (98 s of processor time).

A model that does not finish within the limit is reported as a failure.

3. Checks
=========

The properties checked in every reachable state are listed in the following
table. An error statement inside a rule (a message that the receiving state
does not expect, a plan that writes a way that lost its line, a victim that
is in use) counts as a failed check.

==================================  ===========  =========================================
Property                            Model        Form
==================================  ===========  =========================================
Single writer or multiple readers   protocol     at most one UC or UD copy, and then no other
Every copy holds the latest value   protocol     every valid cluster copy
Read returns the latest write       protocol     checked on each CompData
SF superset of cached copies        protocol     every valid copy and every CompData in flight
Memory image                        protocol     at quiescence, SLC or memory holds the latest
                                                 value unless a cluster holds it dirty, and a
                                                 clean SLC copy equals memory
SF owner exact                      protocol     at quiescence, a UC, UD or SD copy is the owner
Dirty data only from the owner      protocol     checked on each SnpRespData
Tags at P1 include every decision   pipeline     tags read at P0 equal the committed state
No way holds two lines              pipeline     committed SF rows
No way recorded for two lines       pipeline     hazard records
Way record names its line           both         records against the committed tags
A line has at most one owner        pipeline     tracker owners and the write-back entry
Every chain has an owner            pipeline     chains with any entry
No victim in use                    both         checked when a victim is chosen
Dirty data under a dirty tag        pipeline     victim writes to its SLC copy
Parked passes listed once           pipeline     a pass is on the parked list once if it
                                                 is parked and not at all otherwise
Replaying passes queued once        pipeline     the same for the replay FIFO
No tracker idle while a pass is     pipeline     no tracker free in th_ingress or in the
parked on trackers                               slot while the list holds a pass
A pass parked on the write-back     pipeline     the write-back entry is held
entry waits for a held entry
A pass parked on SF ways finds      pipeline     every way of its set locked by another line
every way locked
Every reserved tracker belongs to   pipeline     one woken pass names it, and that pass
one pass                                         replays, is in the pipeline, waits behind
                                                 its line or is parked on another resource
Victim tracker in order             pipeline     checked when P3 takes the slot: no pass is
                                                 parked on trackers
Victim tracker present at P3        pipeline     checked when P3 takes the slot or the
                                                 reservation
Request trackers within the pool    pipeline     counted trackers at most NUM_TRACKERS minus
                                                 INTERNAL_TRACKERS, slot trackers at most
                                                 INTERNAL_SLOTS
Deadlock                            both         see below
A parked pass can be woken          pipeline     rumur liveness, per tracker
==================================  ===========  =========================================

The message model also carries the cover properties listed in the following
table, and rumur fails a run in which a cover is never reached. A
configuration that lacks one of the request types named in a cover reaches
it trivially.

==============================================  ==============================
Cover                                           Reached in
==============================================  ==============================
A plan of ReadUnique, CleanUnique or            th_protocol_all,
WriteUniqueFull in progress on line 0 while     th_protocol_retry_all
another of the three is outstanding there
(six covers, one per ordered pair)
Comp sent to a CleanUnique whose copy was       th_protocol_all,
invalidated before its pass                     th_protocol_retry_all
SnpUniqueFwd in flight while a                  th_protocol_all,
WriteUniqueFull is outstanding                  th_protocol_retry_all
==============================================  ==============================

A stricter form of the six pair covers, in which the second request holds a
tracker, was reached in th_protocol_all. It is not kept, because
th_protocol_retry_all cannot reach it.

The pipeline model carries the cover properties listed in the following
table. A configuration too small for a cover reaches it trivially. A
waiter that links behind its line hands its reservation back (section
6.9), which the model also checks as the invariant "a waiter holds no
reservation".

==============================================  ================================
Cover                                           Reached in
==============================================  ================================
A victim tracker taken from the internal slot   th_pipeline_one_set,
at P3                                           th_pipeline_four_lines,
                                                th_pipeline_four_trackers
A pass parked on trackers                       th_pipeline_four_lines
A request tracker freed to a parked pass stays  th_pipeline_four_lines
counted
A reserved tracker becomes the victim tracker   th_pipeline_four_lines
at P3
A reservation handed back unused                th_pipeline_four_lines
A woken pass hands its reservation back as it   th_pipeline_four_lines
links behind its line
A woken pass parks on another resource with     th_pipeline_four_lines
its reservation
A pass that decided to park on trackers finds   th_pipeline_four_lines
one at P3
Two passes parked on trackers                   th_pipeline_four_lines
A pass parked on SF ways                        th_pipeline_four_trackers
A pass that decided to park on SF ways finds    th_pipeline_four_trackers
one at P3
Two passes parked on the write-back entry       th_pipeline_one_set,
                                                th_pipeline_four_lines
==============================================  ================================

Deadlock is checked by letting the clusters, or the request source, stop at
any point. From then on they issue no requests, stores or evictions, and
the slice must drain. A drained state has a rule of its own, so rumur's
``stuck`` detection reports any state that still holds work and has no rule
to fire. This finds every state from which no further progress is possible.
In the message model the clusters stop only in a state with no message or
PCrdGrant in flight, no re-send due and the write-back entry empty. Each of
these leaves a rule to fire, so every state in which only the clusters
could move still has its stopped copy reached directly.
It does not by itself exclude a cycle that never drains. The only cycles
after the stop are replays, and each replay either commits or parks on a
resource whose release wakes it, so no such cycle exists in these models.
The pipeline model also states for each tracker, as a rumur liveness
property, that a state in which it is not parked can be reached from every
reachable state. This holds when every parked pass can still be woken,
whether or not requests have stopped, and fails on a pass that is parked
for good even where other rules can still fire. rumur checks it after the
search, for the states that the search did not settle.

4. Not Covered
==============

The models do not cover the following:

* More than two clusters, so a SnpUniqueFwd is never sent beside
  invalidations of third-party sharers.
* Line 1 as the line under DCT or copy-back, and ReadShared from a cluster
  holding line 1 (the two lines are handled by identical logic).
* ReadShared and ReadUnique of line 0 allocating in the SLC in the main,
  clean, write and all configurations (covered by the retry
  configurations).
* All three of ReadUnique, CleanUnique and WriteUniqueFull outstanding on
  line 0 at once, which needs a third cluster.
* Two older values of a line told apart. The check that a clean SLC copy
  equals memory passes when both hold older values, which happens only
  while a cluster holds the line dirty and before either is read.
* Partial writes, byte enables, poison, atomics, exclusives, CMOs, persist,
  DWT and DMT as distinct flows. DWT and DMT are modelled as the home
  writing or reading memory.
* QoS classes and the oldest-first order of PCrdGrant. Any cluster with a
  pending retry may be granted.
* The downstream request table and its TxnID (each memory access is one
  atomic step).
* Tag ECC, scrub replays and maintenance passes.
* More than one tag bank, and SF sets whose SLC set is shared.
* A victim tracker that must wait for a second SF victim of its own, which
  cannot occur with three lines per set.
* SF victims in the pipeline model's main configuration, where two lines
  share two SF ways. They are covered by the one-set, four-line and
  four-tracker configurations, which in turn have no second set.
* WriteUnique and CopyBack of lines 2 and 3, and plain reads of lines 0 and
  1, in the one-set and four-line configurations, ReadAlloc of line 3 in the
  four-line configuration, and CopyBack and the allocating reads of line 2
  in the four-tracker configuration. These lines differ from lines 0 and 1
  only in the requests they issue.
* Parking on trackers with three trackers and three lines in set 0, and
  parking on SF ways with three trackers (section 1.2). Each is covered by
  its own configuration, which is the smallest that reaches it.
* The second internal tracker slot. The specification offers the next slot
  in the cycle after a take, so two passes one cycle apart can take victim
  trackers, but they must then be in different SF sets with full sets, and
  the model has victims in one set only. With one slot and one internal
  tracker the slot is empty whenever a pass is parked on trackers (the
  invariant of section 3), so the rule that a pass without a reservation
  parks behind the list even when a slot is offered
  (``i_tracker_list_busy``) never decides a park: with that rule removed the
  model explores the same states.
* The latency of the slot refill, which the model takes as one cycle after
  a free. A longer one widens the window that rule 10 covers for trackers.
* Two passes parked on SF ways at once, which needs five trackers, so a way
  release wakes one pass at a time. A pass woken by the write-back entry
  that parks on it again (one-set and four-line configurations) and one
  woken by a way release that parks on SF ways again (four-tracker
  configuration) were found in runs by hand with a flag added for the
  purpose. The flag is not kept, because it doubles the state count.
* The replay pick, which the specification makes round-robin over the
  trackers in the replay state. The model takes them in FIFO order.
* The maintenance command's claim on the next write-back entry and the
  atomic slot list (microarchitecture sections 2.6 and 3).

5. Rules for the Specification
==============================

The models needed the following decisions. Each is a rule that the
interface specification must state and the RTL must follow.

1. The SF and SLC tags are written at P3 to their final state. A checker of
   the superset property counts a cluster as recorded while a tracker owes
   it a snoop response or awaits its copy-back data.
2. A request gets its hazard entry at the P3 of its first pass. A line
   whose only request has not passed P3 is not locked.
3. A forwarding snoop goes to the SF owner only. An owner that forwards
   keeps its dirty state (UD becomes SD, UC becomes SC). A dirty owner that
   does not forward answers SnpRespData and goes to I.
4. Snooped dirty data is written to the SLC way that the plan holds, or
   else to memory, before the fallback CompData is sent from it.
5. A copy-back is planned at its pass. If the SF lists the requester, the
   plan takes the data, and the data's state decides the write (dirty state
   writes the data, clean state fills only a newly allocated way, state I
   keeps an SLC hit unchanged and fills a new way from memory). If the SF
   does not list the requester, the plan expects state I with no data and
   discards it. Data with any other state is a protocol error.
6. A WriteUniqueFull that hits the SF invalidates the entry at P3, and its
   hazard record keeps the way.
7. A WriteUniqueFull is serialized when its data and every snoop response
   have arrived, and its data is written then.
8. A request with AllowRetry clear always finds the tracker that its
   PCrdGrant reserved. A new request with AllowRetry set is retried while
   any retry is pending, except as interface section 7.2 allows. The model
   takes the strict form and retries every new request while any retry is
   pending.
9. A pass that found its line busy at P1 links at P3 behind the tail seen at
   P1. If that tail has completed since, the pass replays instead.
10. A pass that decided at P2 to park re-checks its resource at P3. If the
    resource was released after P1, the pass replays instead of joining
    the wait list. For trackers the model replays the pass when, at its P3,
    no pass is parked on trackers and a tracker is free in th_ingress or in
    the slot. Microarchitecture section 2.4 states no such re-check for the
    list of passes parked on trackers (section 6.10).
11. The SF victim's tracker is taken at P3 from the internal tracker slot
    that the P2 decision saw. Requests never take the slot, and only P3
    takes it, so the tracker that P2 saw is still there at P3. A pass one
    cycle behind a taking pass sees no slot.
12. A write-back entry records the SF way of its line, taken from the first
    pass that waits behind it, since that pass has read the line's own SF
    set. The way is locked for the life of the chain and the record passes
    to the next waiter like any other. An SF victim that falls on a line held
    only by a write-back entry waits behind it.
13. A victim tracker that becomes owner behind a write-back entry starts its
    plan without a new pass.
14. P0 does not launch a read of a bank whose write buffer is full while the
    pass in P3 writes that bank. A write buffer drains on every cycle its
    bank is not read.

The design rulings in the following table are part of the architecture.
The table names each ruling and gives how the models cover it.

========================  ===========================================  ==========================================
Ruling                    Content                                      Modelled as
========================  ===========================================  ==========================================
Write-back first          an SF victim whose line has a write-back     victim tracker linked behind the entry,
                          entry waits behind that entry                started when it drains (both models)
Copy-back in state I      the data's state decides the copy-back       rule 5 (message model)
                          write, a new way is filled from memory
Downstream TxnID          the th_mem table index, freed after the      not modelled
                          last subordinate response
Own records unlocked      the locked-way mask skips records of the     SfLocked and SlcLocked skip the pass's
                          pass's own line                              own line, a miss with an inherited record
                                                                       takes that way (both models)
Dirty bit at P3           P3 sets the SLC dirty bit on any copy the    victim SLC copy and DCT fallback (both
                          plan may update with snooped dirty data      models)
========================  ===========================================  ==========================================

5.1 Rule 12 in the RTL
----------------------

The pass that creates a write-back entry has read the SF set of its own
line, which holds only half the lines of the SLC set that the victim came
from, so it cannot always name the victim line's SF way. The entry is
therefore made without a record. A pass of the same line that finds the
entry as the tail of the chain at P1 links behind it, and at its P3
``th_hazard`` copies the SF and SLC ways that this pass read (``i_p3_sf_way``
and ``i_p3_slc_way``, which the decision sets to the line's hit ways for a
waiting pass) into the entry's record. The same-set interlock keeps every
other pass of that SF set out of the pipeline meanwhile, so the copied way is
current and no victim choice can overtake it. When the entry frees, its first
waiter inherits the record together with ownership. Until a pass waits
behind it, the entry holds no lock, and an SF victim on its line links the
victim tracker behind the entry (the write-back-first ruling), which is what
the interface specification requires in section 4.12.

``th_pipeline.m`` models exactly this form: the entry starts without a record
and takes it in the Link step of its first waiter. The SLC part of the copied
record is always empty in the model, because the line left the SLC when the
entry was made. In the RTL the entry made by a set/way clean keeps its
line's SLC way in its record (microarchitecture section 2.6), which the model
does not cover. ``th_hazard`` checks in simulation that no two lines record
one SF or SLC way, that every owner insert finds no live entry of its line,
that an SF victim line holds no record and has no waiter, and that the first
waiter behind a write-back entry finds no SLC copy other than the one its
entry records.

6. Counterexamples
==================

Each counterexample in sections 6.1 to 6.8 was found by the models with the
named rule removed, at the sizes that the models had before the cut
described in section 2. Section 6.9 is a counterexample against the
specification, found with every rule in place, and section 6.10 one found
with rule 10 removed for trackers. The final models contain every rule and
the change of section 6.9, and pass. At the present sizes, rule 12 removed makes the one-set
configuration fail with "SF victim is a line in use" after 97,577 states,
and rule 9 removed makes the main configuration fail "every chain has an
owner" after 677 states. Rule 10 removed for the write-back entry makes the
one-set configuration fail "a pass parked on the write-back entry waits for
a held entry" after 248,389 states, and removed for SF ways makes the
four-tracker configuration fail "a pass parked on SF ways finds every way
locked" after 10,430 states. The other counterexamples have not been rerun
at these sizes.

6.1 Write-back entry overtaken by a victim
------------------------------------------

Without the write-back-first ruling, in the message model:

1. Cluster A writes back line 0 (value 1), and the SLC holds it dirty.
2. A reads line 0 (UC, value 1) and stores value 0 (UD).
3. B's ReadShared of line 1 allocates the SLC way, so line 0 (value 1) goes
   to the write-back entry, and takes the SF entry, so a victim tracker
   snoops A.
4. The victim tracker writes A's value 0 to memory, then the write-back
   entry drains and writes value 1 over it.

The memory image check fails at quiescence. Fix: the victim tracker links
behind the write-back entry and starts when it drains.

6.2 Copy-back with state I into a new SLC way
---------------------------------------------

Without the copy-back-in-state-I ruling, in the message model:

1. A holds line 0 UD (value 1) and issues WriteBackFull.
2. B's ReadShared sends SnpSharedFwd to A. A declines, returns SnpRespData
   and goes to I. The home writes value 1 to memory and serves B. The SF
   still lists A as owner.
3. The WriteBackFull passes, finds A listed and allocates the SLC way.
4. A's CopyBackWrData carries state I. Nothing is written, and the way holds
   its previous occupant's bytes under line 0's tag.

Fix: a newly allocated way that receives state I is filled from memory.

6.3 Woken request blocked by its own record
-------------------------------------------

Without the own-records-unlocked ruling, in the message model:

1. B's WriteUniqueFull of line 0 hits the SF and invalidates the entry. Its
   record keeps the single SF way locked.
2. A's ReadUnique of line 0 waits behind it and becomes owner when it
   completes.
3. The ReadUnique misses in the SF. The only way is locked by the record it
   inherited, so it parks, and the record is released only when it
   completes.

rumur reports a deadlock. Fix: the locked-way mask excludes records of the
pass's own line, and a miss with an inherited record allocates that way.

6.4 Dirty data under a clean SLC tag
------------------------------------

Without the dirty-bit-at-P3 ruling, in the message model with reads
allocating:

1. A reads line 0. The SLC allocates it clean (value 0) and A gets UC.
2. A stores value 1 (UD).
3. B's ReadShared sends SnpSharedFwd to A, which declines and returns
   SnpRespData. The home writes value 1 into the SLC way, whose tag stays
   clean.

Memory holds 0 under a clean SLC copy of 1, so the value is lost when the
way is evicted. The pipeline model finds the same for a victim tracker that
writes its line's SLC copy. Fix: P3 sets the dirty bit on every SLC copy
that the plan may update with snooped dirty data.

6.5 Waiter linked behind a completed tail
-----------------------------------------

Without rule 9, in the pipeline model:

1. Tracker 2's CopyBack of line 2 commits as owner.
2. Tracker 1's CopyBack of line 2 launches. At P1 the CAM finds tracker 2
   as tail, and P2 decides to link.
3. Tracker 2 completes before tracker 1 reaches P3.
4. At P3 tracker 1 links behind the freed entry and is never woken.

The check that every chain has an owner fails. Fix: rule 9.

6.6 Parking after the wake-up
-----------------------------

Without rule 10, in the pipeline model:

1. A write-back entry holds line 1, whose SF way it records, and tracker 1
   owns line 2 in the other way.
2. Tracker 0, owner of line 0, replays, misses in the SF and finds both ways
   locked, so P2 decides to park.
3. Tracker 1 completes and the write-back entry drains before tracker 0
   reaches P3. Both wake-ups find no parked pass.
4. Tracker 0 parks at P3, and a later request to line 0 waits behind it.

rumur reports a deadlock. Fix: rule 10.

6.7 SF victim with waiters behind a write-back entry
----------------------------------------------------

Without rule 12, in the pipeline model:

1. A dirty SLC victim puts line 1 in the write-back entry while line 1 stays
   in SF way 1.
2. A read of line 1 links behind the write-back entry. It holds no record,
   and the entry records only the SLC way, so way 1 is unlocked.
3. A pass for another line misses and chooses way 1, whose line has a
   waiter.

The victim-in-use check fails. If the victim tracker were linked at the
tail, the waiting read would be served before the back-invalidation
collects the dirty copy. Fix: rule 12.

6.8 Victim tracker taken by ingress
-----------------------------------

Found in the pipeline model without the own-records-unlocked ruling, where
a woken pass takes an occupied way as victim instead of its recorded way:

1. Two trackers are busy and one is free when the pass reaches P2, which
   counts the free tracker for its SF victim.
2. A request arrives and ingress takes the free tracker.
3. At P3 no tracker is free for the victim.

With every ruling in place the case is not reached at this size, but it
depends only on timing. Fix: rule 11, which then took the tracker from the
free pool at P2. The tracker is now taken at P3 from the internal slot,
which ingress never takes.

6.9 Reservation held behind a parked owner
------------------------------------------

Found in the four-line configuration with every rule in place, where the
model follows microarchitecture section 2.4: a woken pass keeps its
reserved tracker through a wait behind its line. The shortest trace, from a
run of the verifier on one thread, is:

1. A ReadAlloc of line 0 puts line 0 in SF way 0 and in the SLC, clean, and
   a read of line 2 takes SF way 1. Both complete.
2. A read of line 3 finds the set full and takes line 0's way. Its victim
   tracker, tracker 2 from the internal slot, owns line 0 and marks line 0's
   SLC copy dirty. The read completes.
3. A ReadAlloc of line 1 on tracker 1 finds the set full of lines 3 and 2
   and no tracker offered, and parks on trackers. A ReadAlloc of line 0 on
   tracker 0 launches, tracker 2 completes before its P1, and it too finds
   the set full and parks behind tracker 1. Tracker 2 goes to tracker 1,
   reserved.
4. Tracker 1 replays and commits with tracker 2 as the victim tracker of
   line 2, and line 0's dirty SLC copy goes to the write-back entry.
   Tracker 2 completes and goes to tracker 0, reserved. Tracker 1 completes
   and is freed to th_ingress.
5. A new ReadAlloc of line 0 on tracker 1 launches ahead of tracker 0's
   replay and links behind the write-back entry. Tracker 0 replays and
   links behind tracker 1, keeping tracker 2 reserved.
6. The write-back entry drains. Tracker 1 becomes owner of line 0, replays,
   finds the set full of lines 3 and 1 and no tracker offered, and parks on
   trackers.

Expected: section 2.4 lets a pass park on trackers only when a tracker that
will free is in flight, so that the list is always woken. Seen: tracker 1
waits for a tracker, tracker 0 waits behind tracker 1, and tracker 2 is
reserved for tracker 0, so no tracker frees and no pass moves. Trackers 0
and 1 are all that the requests may hold, so no new request comes either.
rumur reports a deadlock once requests stop, and with deadlock detection
off the liveness property "a parked pass can be woken" fails. The case
breaks the last sentence of section 2.4, because a tracker reserved for a
pass that waits behind the parked pass is busy but never frees, and the
last deadlock-freedom rule of section 5, because the reservation makes the
owner of the line wait on its own waiter.

While requests keep arriving, the deadlock in the full build needs every
tracker held this way: the 112 that requests may hold all waiting in such
chains or parked, and the internal trackers reserved for the waiters or
sitting in the two slots, which the list does not take. Once requests stop,
it needs only the trackers of the chain, because a parked pass is given only
trackers that free and never those idle in th_ingress (microarchitecture
section 2.5). Before the change below, the directed test pipe_reserved_owner
stopped the reduced build in this way with 15 of its 32 trackers busy.

Change made in the specification, the model and the RTL: a woken pass that
links behind its line hands its reservation back at that P3, as a commit
without a victim does (microarchitecture section 2.4). With it the
four-line configuration passes (section 2), and pipe_reserved_owner
completes on the RTL.

6.10 Parking on trackers after the last free
--------------------------------------------

Found in the four-line configuration, with the change of section 6.9 made,
when rule 10 is removed for trackers, as microarchitecture section 2.4
has it:

1. ReadAlloc of lines 0 and 1 take SF ways 0 and 1, and line 0's
   completes.
2. A read of line 2 finds the set full, takes line 0's way and tracker 2
   from the slot as victim tracker. Line 1's ReadAlloc completes.
3. A read of line 3 on tracker 0 finds the set full of lines 2 and 1 while
   tracker 1 (the read of line 2) and tracker 2 (the victim) are busy, so P2
   decides to park on trackers.
4. Trackers 2 and 1 complete before its P3. No pass is parked yet, so both
   are freed to th_ingress.
5. At P3 the pass joins the list of passes parked on trackers, and no
   tracker is left to free.

Expected: a tracker that will free is in flight (section 2.4). Seen: the
invariant "no tracker is idle while a pass is parked on trackers" fails
after 65,688 states, and with that invariant removed rumur reports a
deadlock. Fix: rule 10 for trackers, which the model has and which section
2.4 now states. The RTL re-checks at P3 for trackers as for the other
resources. In the RTL every other tracker would have to free in the
cycles between the P2 and P3 of the pass, so the case needs a nearly idle
slice.

6.11 Planted faults
-------------------

Nine faults were planted once each and then removed. The faults and the
checks that caught them are listed in the following table.

=====================================================  ====================================
Fault                                                  Caught by
=====================================================  ====================================
ReadUnique skips the invalidation of other sharers     SF superset of cached copies
An owner forwarding SnpSharedFwd stays UC              single writer or multiple readers
The home reads memory when the SLC holds the line      memory image at quiescence
The interlock ignores the bank write buffer            tags at P1 include every decision
A ReadUnique parks for good on a dirty SLC way         deadlock
A victim tracker behind the write-back entry never     deadlock
snoops once the clusters have stopped
A released write-back entry wakes only the oldest      a pass parked on the write-back
parked pass                                            entry waits for a held entry
A freed tracker goes to th_ingress while a pass is     no tracker idle while a pass is
parked on trackers                                     parked on trackers
A reservation handed back stays reserved               every reserved tracker belongs to
                                                       one pass
=====================================================  ====================================

The fifth and sixth faults were planted in the main configuration of the
message model after the clusters were limited to stopping with nothing in
flight, and each was also caught with the clusters free to stop at any
point. The last three were planted in the pipeline model at its present
sizes, the first in the one-set configuration (466,116 states) and the
other two in the four-line configuration with the change of section 6.9
made (89,779 and 329,858 states).

Together with sections 6.1 to 6.10 this shows that the following checks can
fail: single writer or multiple readers, SF superset, memory image,
deadlock, tags at P1, at most one owner, every chain has an owner, victim in
use, dirty data under a dirty tag, no tracker idle while a pass is parked on
trackers, a pass parked on the write-back entry waits for a held entry, a
pass parked on SF ways finds every way locked, every reserved tracker
belongs to one pass, and the liveness property. The remaining checks (every
copy holds the latest value, read returns the latest write, CompData in
flight listed, SF owner exact, dirty data only from the owner, the three
way-record checks, parked and replaying passes listed once, victim tracker
in order and present at P3, and request trackers within the pool) were not
shown to fail by a planted fault.

7. Directed Tests
=================

Each counterexample of sections 6.1 to 6.8 becomes a top-level directed
test. Section 6.9 is built by pipe_reserved_owner, which stopped the RTL
before the change of that section and completes since, and section 6.10
has no test, because no stimulus at the ports has been found that frees
every busy tracker between a pass's P2 and P3. The stimulus and expected outcome
of each are listed below, with lines X and Y in one SF set
and one SLC set. Where a test needs a full set, the other ways are filled
with lines that other clusters hold, and a way is kept locked by holding its
transaction open (the testbench delays the CompAck or the subordinate
response).

1. Victim behind a write-back entry. Cluster A writes back line X, reads it
   back UC and stores to it. A read of line Y in the same SF and SLC set
   allocates in the SLC. Expected: the write-back of X's old SLC data
   reaches the subordinate before the back-invalidation's data, and a final
   read of X returns A's stored value.
2. Copy-back losing its data to a declined forwarding snoop. A holds X UD
   and issues WriteBackFull. B's ReadShared reaches A first, and A answers
   SnpRespData. Expected: B receives A's data, A's CopyBackWrData carries
   state I, and a later SLC hit on X returns A's data with no stale bytes.
3. Woken request after a WriteUniqueFull. With every other way of the SF
   set locked, B's WriteUniqueFull to X is followed at once by A's
   ReadUnique to X. Expected: the ReadUnique completes, allocating the way
   X held.
4. DCT fallback into a clean SLC copy. With reads allocating, A reads X (SLC
   clean), stores, and B reads X while A declines the forwarding snoop.
   Expected: the SLC copy is dirty, and after the way is evicted memory
   holds A's value.
5. Back-invalidation of a line with a clean SLC copy. A holds X UD while the
   SLC holds X clean, and a non-allocating read of Y takes X's SF way.
   Expected: the victim flow writes A's data to the SLC copy, which is then
   dirty, and memory holds it after eviction.
6. Owner completing while a waiter is in the pipeline. A request to X is
   issued so that it reaches P1 the cycle before X's owner completes (the
   subordinate or CompAck timing is forced in the testbench). Expected: the
   request completes, and the hazard table is empty at the end.
7. Resource released while a pass parks. All ways of an SF set are locked
   by two chains, a request to a third line of the set arrives, and both
   chains end within two cycles of its P2. Expected: the request completes
   without any further traffic.
8. Waiter behind a write-back entry. A dirty SLC victim sends line X to the
   write-back pool while X stays in the SF, a read of X waits behind it,
   and a miss to another line of the set follows. Expected: X's SF way is
   not chosen as victim while the write-back entry or its waiter holds X.
9. Last free tracker. With all but one tracker busy, a pass that needs an
   SF victim is at P2 when a new request arrives. Expected: the victim flow
   gets a tracker, the new request is accepted or retried, and both
   complete.
10. Retry credit. With every ingress tracker busy, a cluster's request gets
    RetryAck. Expected: PCrdGrant follows when a tracker frees, and the
    re-sent request with AllowRetry clear is accepted.
