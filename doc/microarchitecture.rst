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
                responder, tracker pool and QoS reservations
                (th_ingress_pool), RetryAck and oldest-first PCrdGrant
                (th_ingress_retry)
th_hazard       Address CAM over trackers and write-back entries, owner and
                waiter chains with way records, locked-way masks, wake-up
th_tracker      P0 arbitration, P3 commit, set/way maintenance and error
                reports. The P2 decision table sits in th_trk_decide
th_trk_table    Tracker entries and plans inside th_tracker, replay pick,
                parking lists and step schedulers (th_trk_pick), with step
                completion and readiness in th_trk_steps
th_trk_store    Request copy of every tracker, in register-file macros in
                the full build, read through nine registered ports by the
                replay candidate, the step schedulers and the error reports
th_sf           SF tag banks with SECDED, lookup, victim choice, tag sweep
th_slc          SLC tag banks with PLRU, partition masks, allocation, data
                banks with SECDED and poison, in-order data command queue
th_snoop        Snoop fan-out at one flit per cycle, forwarding snoops ahead
                of multicast, response gathering
th_dbuf         One line buffer per tracker in masked register-file macros,
                a rank per byte in flip-flops, zero fill, cancel and poison
th_atomic       Operand store of 16 slots and a three-stage ALU
th_excl         SF-based pass or fail, 64-entry non-snoopable monitor
th_mem          64-entry downstream table, DMT, DWT, ReadNoSnpSep, persist
                CMOs, subordinate responses
th_mem_pool     Write-back pool of SLC victim lines inside th_mem, with
                SECDED per word
th_regs         APB4 registers, configuration, maintenance, error log,
                interrupt
th_rsp_route,   Inbound response and data steering by TxnID space
th_dat_route
th_rsp_tx,      Outbound response and data arbitration onto the links
th_dat_tx
th_reset_pipe   Reset register at the port, one reset copy per unit, output
                gate and transmit credit hold (section 1.1)
==============  ==============================================================

The unit synthesis figures in this document were taken with
``syn/synth.sh``, the script that ``make synth`` runs for a whole build, on
the unit alone with ``SYN_PARAMS`` for its size. No make target synthesizes a
unit alone.

1.1 Reset distribution
----------------------

``i_rst_n`` is registered once in th_reset_pipe at the port, and that
register drives 17 copies, one per unit and one for th_home's own flops, and
a gate copy for the ports. Each unit takes its reset from its own copy, so
the only large reset nets lie inside the units. The copies carry the ``keep``
attribute, because synthesis would otherwise merge them into one flop. The
units enter and leave reset two cycles after the port, and interface section
1.1 counts its cycles with that latency. The two cycles are covered at the
ports as given in the following table.

=======================  =====================================================
Port                     Handling
=======================  =====================================================
``o_*_lcrdv``,           Gated by ``i_rst_n``, the port register and the gate
``o_*_flitv``,           copy. They are low from the first cycle that
``o_pready``             ``i_rst_n`` is low until every unit has taken its
                         reset, even after a one-cycle pulse
``i_tx_*_lcrdv``         A credit that arrives while ``i_rst_n`` is high but
                         the port register or the gate copy is low is held,
                         at most two per channel, and passed to the unit one
                         per cycle once both are high
Other inputs             Need no handling, because no flit arrives without a
                         credit and an APB4 access waits for ``o_pready``
=======================  =====================================================

The reset paths are timed where given in the following table.

====================================  ========================================
Path                                  Timed by
====================================  ========================================
``i_rst_n`` to the port register,     Block estimate of ``make synth``. The
the held credits and the output       gate is a port-to-port path and has the
gate                                  20% of the period between the two port
                                      budgets
Port register to the copies           Block estimate of ``make synth``
Copy to the flops of its unit         Layout of the unit in ``make pnr``, from
                                      its ``i_rst_n`` port at the 40% input
                                      budget. It is left out of the block
                                      estimate, because the net has no buffer
                                      tree before placement
====================================  ========================================

No layout of the whole slice places the copies. Each copy must sit beside
its unit, so that its clock-to-output delay and the short wire to the unit
stay within the 40% budget that the unit layout assumes.

2. Main Pipeline
================

2.1 Stages
----------

The stages and their timing are given in the following table. Every stage
is planned for one 2.22 ns cycle at the slow corner, which the synthesized
block does not yet meet (section 3.12 and the README's measured results).

=====  =======================================================================
Stage  Work
=====  =======================================================================
P0     th_tracker picks one candidate and drives the SF and SLC P0 valid and
       address combinationally. th_sf and th_slc start the tag RAM read in
       the same cycle. A bank that reports a block (its write buffer must
       drain) is not launched into
P1     RAM outputs valid. SECDED syndromes and per-way tag compare in
       parallel. Hazard CAM, from th_hazard's own copy of the P0 address,
       and exclusive monitor compare. Results registered into P2, the SF
       and SLC lock masks, the SF way record and the partition mask in
       th_sf and th_slc
P2     Decision table on opcode, SF state, SLC state, hazard, locked ways,
       exclusive result and victim resources. The SF and SLC allocations
       start at flip-flops of their own units, and the SF victim address is
       combinational within P2
P3     The registered decision drives every commit: tag rows into the bank
       write buffers, hazard insert, victim hand-off, plan write, SLC data
       command and forwarding snoop hand-off
=====  =======================================================================

Candidates at P0 are the ingress head, the replay candidate (woken waiters,
unparked passes and scrub replays) and the maintenance command. The
maintenance command goes first when it is ready (section 2.6). The ingress
head and the replay candidate are served round-robin, and the ingress head
gets at least every other slot while it has a request. th_tracker takes
requests from th_ingress into two registered slots and launches from the
first. The ready is the request valid while the second slot is empty, so the
launch choice never reaches it. An idle pipeline therefore launches a
request in the cycle after th_ingress offers it (section 2.5).

The replay candidate comes from flip-flops. A tracker in the replay state
is picked round-robin and its index registered. th_trk_store reads the
request copy at the pick and returns it in the next cycle, and the pick
registers it once more before the candidate is offered. The P0 choice and the
tag addresses therefore depend neither on the 128-way pick nor on the store's
read. A replayed pass can launch in the third cycle after its tracker enters
the replay state, and a candidate blocked by the same-set interlock keeps its
place until it launches.

2.2 Same-set interlock
----------------------

No pass is launched at P0 while a pass in P1 to P3, or a row in a tag write
buffer, holds the same SF set or the same SLC set. A pass therefore always
reads tags that contain every earlier decision, and the hazard CAM always sees
every earlier owner of the line, so there is no forwarding path.

A P3 commit is written into the tag write buffer of its bank, and a buffered
row is written to the RAM on the first cycle its bank is not read. Each SF
bank buffers one row. Each SLC bank buffers one row of its own, and one spare
row is shared by the four SLC banks. A commit takes its bank's own row when
that row is empty or is being written, and otherwise the spare. The spare is
written ahead of the bank's own row. Only one bank is read per cycle, so only
one SLC bank can hold two rows at a time, and the spare acts as a second row
in every SLC bank.

P0 does not launch into a bank while the pass in P3 writes that bank and the
rows that could take its commit are full. For the SF this is the bank's row.
For the SLC it is the bank's own row together with a spare that holds a row
of the same bank. The interlock compares the P0 set with the set of every
buffered row, which th_sf and th_slc present on ``o_wbuf_addr`` and th_slc
also on ``o_wbuf_spare_addr``.

The checks are made a cycle ahead and registered, so the P0 choice and the
tag addresses come from flip-flops. Each candidate (the ingress head, the
replay candidate and the maintenance command) is compared with the sets that
P1 to P3 will hold in the next cycle, which are those of P0 to P2 now, and
with every row that the write buffers can hold then, which are the rows held
now and the P3 commit. A bank counts as blocked in the next cycle whenever
the pass now in P2 falls in it and its buffer holds or takes a row. The
check is therefore never looser than the live one, which an assertion
compares at every launch, and it can hold a candidate one cycle longer. The
data command queue and initialization hold every candidate alike, so they
gate the launch after the choice.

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

th_hazard registers the P0 address itself, so the masks and the pass's own
SF way record leave it from its P1 logic, and th_sf and th_slc register
them into P2. th_slc registers the partition mask of the pass's group with
them. The way choices and the victim fields at the unit outputs therefore
start at flip-flops of th_sf and th_slc. A partition mask written by
software applies to the passes that reach P1 after the write.

th_hazard, th_sf and th_slc were synthesized alone with ``syn/synth.sh`` at
the full size with no override. The results are given in the following
table, where the slack is a pre-placement estimate at the slow corner with
the unit port budgets of ``syn/constraints.sdc``.

==================================  =========  =========  =========
Result                              th_hazard  th_sf      th_slc
==================================  =========  =========  =========
Cells                               91,331     64,963     52,355
Flip-flops                          10,193     7,590      6,700
RAM macros                          0          80         264
Worst setup slack before placement  +344.4 ps  +39.1 ps   +113.5 ps
==================================  =========  =========  =========

The worst paths run from ``i_p3_wb_valid`` to ``o_p3_victim_waits`` in
th_hazard, from ``i_p0_addr`` to a tag macro's address in th_sf and from
``i_p2_read_way`` to ``o_p2_read_addr`` in th_slc. The th_sf path ends on the
20 macros of one tag bank, which the estimate drives from a single gate with
no buffer tree. The th_slc path no longer exists: th_slc now registers the
set/way read way a cycle before the pass's P2, because th_tracker holds the
way of a set/way command from its acceptance (th_tracker asserts that it is
stable at P2), and the select runs from flops. The table is from the RTL
before that change.

A valid SF victim is given an internal tracker by the P2 decision, and
th_tracker takes it at P3 (section 2.5), where it becomes owner of the
victim line. At P2 the line address of any SF victim that the pass finds is
also compared with every hazard entry on a second port of th_hazard, and the
result is used only when the pass takes the victim. On a match, which can only be a
write-back entry with no waiter, the victim tracker starts as a waiter
behind that entry, which completes without needing any other transaction.
A dirty SLC victim gets a write-back entry at P3. Its data is read from the
data bank ahead of any write to the way, and the entry holds the address in
the hazard table until the subordinate has accepted the write and the data
has been sent. When that line is also the pass's SF victim, the victim
tracker waits behind the new entry. th_tracker compares the two lines at P2
and hands the registered result to th_hazard at P3.

A write-back entry starts without a way record, because the pass that
creates it has read only its own SF set, and an SF set holds half the lines
of an SLC set. The first pass that links behind the entry has read the
line's own SF set under the same-set interlock, so at its P3 it writes the
SF and SLC ways it found into the entry's record. From then on the line's SF
way is locked, and the record passes down the chain like any other. An SF
victim therefore never falls on a line that has a waiter, and one that falls
on a line held only by a write-back entry waits behind it. The SLC part of
such a record is empty, because the line left the SLC when the entry was
made, except for the entry of a set/way clean (section 2.6).

2.4 Parking, scrub and replay
-----------------------------

A pass that lacks an internal tracker, a write-back entry, an unlocked SF
way or an atomic slot parks on that resource's list without writing any
state. A released write-back entry, SF way or atomic slot wakes every pass
parked on it, and a woken pass that still finds nothing parks again. A pass
that decided at P2 to park replays instead at P3 when its resource was
released after its P1, trackers included, so that a release it did not see
cannot leave it parked with nothing left to wake it. A pass
that sees a nonzero syndrome in any tag word writes the corrected row back
and replays. The replay carries a flag and decides on the corrected words
even if the syndrome repeats, which is then logged as a hard error, so a
stuck bit cannot livelock a set.

The list of passes parked on trackers is a FIFO in th_trk_table. While it
holds a pass, every tracker that the free pick releases, whether it served
a request or an internal flow, goes to the oldest parked pass instead of
th_ingress (``free_to_list``). That tracker enters the reserved state, and
the pass replays with it (``rsv_valid_r`` and ``rsv_trk_r``). A pass that
needs a victim while the list holds a pass parks behind it, even when
th_ingress offers an internal tracker (``i_tracker_list_busy``), so the
list is served in order. th_ingress counts the tracker as busy until it is
freed to th_ingress, so a request tracker handed on in this way stays
counted against its class.

A woken pass keeps its reservation through a park on another resource or
a scrub replay, and uses it as the victim tracker at the P3 commit that
takes a victim. A pass that commits without a victim, because a way was
freed or its line entered the SF while it waited, hands the reservation
back, and so does a pass that links behind its line (``rsv_return``). The
reserved tracker is loaded at that P3 with no steps and no line
(``unused_rsv_hit``), so the free pick releases it a few cycles later to the
next parked pass or to th_ingress. A reserved tracker is therefore never
lost. A waiter must not keep one, because the owner ahead of it may be the
pass parked for that very tracker, and neither would move again. A pass
parks on trackers only when the pass ahead of it has just taken one, when
every tracker is busy or when the list already holds a pass, so that a
tracker that will free is in flight. The pipeline model checks that the
list is always woken with these rules (``doc/protocol_model.rst`` section
6.9).

2.5 Ingress
-----------

th_ingress checks the request at the head of its receive buffer, takes a
tracker for it and places it in a two-entry queue in front of P0. Room in the
queue is read from its registered count, so the P0 launch choice reaches only
the queue's count and read pointer, and never the head decision or the
tracker pool. With the queue empty, a request flit valid in cycle 0 is
decided in cycle 1, taken into th_tracker's first slot in cycle 2 and
launched at P0 in cycle 3. Every input that updates
the pool is registered or reaches no more than a few gates before a flop, as
given in the following table.

==================  ==========================================================
Input               Path inside th_ingress
==================  ==========================================================
i_req_ready         Queue count and read pointer only
i_trk_free          Registered at the boundary, counted by the pool one cycle
                    later
i_int_take          Clears the head internal slot and moves the head. The
                    taken tracker is marked busy in the next cycle. It comes
                    from a th_tracker flop at P3
i_rsp_ready         Frees the response register and selects between the two
                    grant choices below
==================  ==========================================================

The head decision itself settles late in the cycle, because the granted
flag of the head's class and cluster is read through a one-hot AND-OR over
all 128 pairs before the request can be accepted, retried or dropped. The
fresh take and the drop of a held tracker that follow from it therefore
reach no adder in the pool. The per-class usage counts, the shared total and
the request total are formed for each of the four combinations of take and
drop, and the two signals only select one of them. The spare count is formed
the same way for both values of the take.

Internal trackers are offered from two slots, so the next slot is offered in
the cycle after a take. The P2 decision picks the head slot and th_tracker
takes it at P3, from a flop. The pass one cycle behind a taking pass sees no
internal tracker and parks. Later passes that need one park behind it, and
each is woken by the next tracker that frees anywhere in the slice (section
2.4), while the slots stay in th_ingress. A run of SF misses into full sets
therefore takes victim trackers at the rate at which trackers free. The slots and
the fresh candidate for requests are refilled from the free trackers, the
internal slots from the lowest index and the fresh candidate from the
highest.

The PCrdGrant choice is made in one cycle and acted on in the next, as given
in the following table. Cycle r is the cycle in which the RetryAck is loaded
into the response register.

=======  =====================================================================
Cycle    Grant path
=======  =====================================================================
r        RetryAck loaded. The retry joins its class queue as youngest, with
         the cycle as its stamp, or is added to its overflow count
r+1      Choice: the head of each class queue, then of the classes that may
         take a tracker the oldest aged head, else the highest class. Class
         and cluster of both choices are registered
r+2      Grant: the chosen class is checked again for room, a fresh tracker
         is held for it and PCrdGrant is loaded. The granted count and the
         class queue are updated at the end of the cycle
=======  =====================================================================

The choice is made twice in every cycle, once on the queues as they stand
and once as they will stand after the grant that may fire in the same cycle.
In the second case the granted class offers the second entry of its queue.
Both choices are registered, and the grant, registered beside them, selects
one of them in the next cycle. The late ready of tx_rsp therefore reaches
only a flop, and grants can be sent in consecutive cycles. A choice
whose class has lost its room by the grant cycle is dropped, and a new choice
is made from the current state. A new request is never accepted in the
cycle of a grant.

The rule of interface section 7.2 for new requests while retries wait uses
a flag per class, registered in the cycle before from the room of the class
and the spare count of the pool. The spare count holds the free trackers
that are not in an internal slot, the fresh candidate included. It is a
register that rises with each free and each dropped hold and falls with
each internal refill and each fresh take. A refill of the fresh candidate
moves a tracker between two counted places and leaves the count unchanged.
The count can fall by two in one cycle (an internal refill and a take), so
with more than four at the flag at least three are left when the flag is
used. After the acceptance the fresh candidate is then refilled for a grant
in the next cycle, even when an internal slot is refilled in the same cycle.
An assertion in th_ingress checks this after every acceptance made while
retries wait and a waiting class may take a tracker. The room of a class falls by at most one per cycle, and a
class that takes from its own reservation leaves the room of every other
class unchanged while the reservations fit in the pool.

A request whose class holds fewer trackers than its reservation, and has no
retry of its own waiting, may also pass the retries of other classes when
the room of its class is four or fewer. It uses a second flag, registered in
the same cycle from the spare count and from the trackers left in the pool
for requests, each of which must exceed four. The take leaves the shared part
and the other reservations as they were, and the two margins keep the fresh
candidate and the pool room for a grant in the next cycle, as for the flag
per class. The pool margin is needed when the reservations add up to more
than the pool, because every take then uses room that another class could
be granted. Both margins apply only while a class with a waiting retry may
take a tracker. While none may, the request is accepted without them.
The flag is registered, so it cannot see a tracker that frees in the cycle
of the acceptance. When that free gives a waiting class room and refills an
internal slot, the grant chosen in the next cycle finds no tracker and waits
for the next free that internal flows do not take (interface section 7.3).
Without the acceptance, the last class-3
requests of a slice whose other classes fill their share would be retried
while the class-3 reservation still had room.

Each retry is kept as its own entry of cluster and 16-bit stamp. The first
three entries of each class are held in flip-flops, and the choice reads the
first two. Their stamps rise from head to tail, so only these two are
compared with the age limit. The entries behind them are placed in a linked
list per class in a 256-row two-port RAM (th_ram_1r1w) that the four
classes share. A row holds an entry and the row of the next one. Each class
keeps one empty row at the tail of its list, so a RetryAck writes a single
row, its entry and the free row taken as the new tail. Free rows are found
by a priority pick over a 256-bit free mask.

A grant shifts the flip-flops of its class. When the class has stored
entries, the row at the head of its list is read in the same cycle and
lands in the flip-flops in the next. The read is made for the class chosen
in the previous cycle whether or not the grant fires, so the late grant
reaches only flops. When the same class is granted twice in a row, the row
to read is taken from the read data of the cycle. A RetryAck row is written
one cycle after the RetryAck, and a read of that row in the same cycle
takes the write register instead. With three entries in flip-flops and one
cycle of read latency, the first two entries of a class are always in
flip-flops, so grants of one class can be sent in consecutive cycles.

A RetryAck is counted instead of queued when its class queue has no room
or its class already has retries in overflow. A queue has room while it
holds fewer than three entries or a RAM row is free. The decision uses only
registered state, and the late RetryAck reaches only flops through it. The
overflow counts, 9 bits for each of the 128 class and cluster pairs, hold the
256 TxnIDs of one cluster.

Counted retries are moved to the queues from a pick registered one cycle
ahead. Among the classes with counts and room, the pick takes the next class
after the last one moved, and within it the next cluster with a nonzero
count after the last one moved from that class. In the next cycle the move
is pushed into the picked class like a RetryAck, with that cycle as its
stamp, unless a RetryAck is loaded or the class has lost its room. The pick
made in the cycle of a move does not see the count it lowers, so it is
discarded, and at most one move is made every second cycle. The write port
of the RAM is therefore never wanted by a move and a RetryAck together.

The granted counts are 8 bits. Granted and overflow counts change at one
pair per event. Each event has one adder, reached through a one-hot AND-OR
read, and the pairs have write enables only. th_ingress was synthesized
alone with ``syn/synth.sh``, at the reduced size with
``SYN_PARAMS="-G NUM_TRACKERS=32 -G INTERNAL_TRACKERS=4"`` and at the full
size with no override. The results are given in the following table, where
the slack is a pre-placement estimate at the slow corner.

==================================  =============  =============
Result                              Reduced build  Full build
==================================  =============  =============
Cells                               34,103         39,328
Cells in th_ingress_retry           23,377         23,740
Flip-flops                          4,973          5,459
RAM macros (fakeregfile_128x64)     2              2
Worst setup slack before placement  +171.1 ps      +176.5 ps
==================================  =============  =============

The per-unit limit in make synth is 50,000 cells. The receive buffer (8
flits of 127 bits) takes 4,518 cells and the tracker pool 4,186 (reduced) or
9,044 (full). At both sizes the worst path starts at i_rsp_ready with its
port budget and runs through the grant, which selects the class of the
fresh take, into the pool's shared total. In the whole reduced build,
synthesized before the overflow counts were added, th_ingress had +390.7 ps,
from the receive buffer into a granted count.

2.6 Set/way maintenance
-----------------------

th_tracker takes the command from th_regs into th_trk_maint, which holds the
command state, its line hold and its write-back wait, when it has
none and answers with a one-cycle ready, so the command is taken exactly
once. th_regs presents a command only after the tag sweep, and P0 launches
nothing before it either. The command is launched as a pass whose line
address holds SET in its SLC set bits and zero above, under the same-set
interlock like any pass. The pass needs no tracker. At P1 th_hazard leaves
out the line compare for this pass, so the SLC locked-way mask covers every
line of the set with a transaction in flight. At P2 th_slc returns the valid
bit, dirty bit and line address of way WAY from the corrected row, and the
decision takes the outcome given in the following table.

======================================  ========================================
Condition at P2                         Outcome
======================================  ========================================
Tag error in a row read, first pass     Corrected rows written back, launched
                                        again with the replay flag
WAY invalid, or clean with OP clean     No change, finished
WAY locked                              No change. The line in WAY is held at
                                        the ingress, and the command is
                                        launched again after the next tracker
                                        or write-back release
WAY clean, OP invalidate or clean and   WAY invalidated, finished
invalidate
WAY dirty, OP invalidate                WAY invalidated and its data dropped,
                                        finished
WAY dirty, OP clean or clean and        Launched again after the next
invalidate, no write-back entry free    write-back release, which it takes
                                        ahead of every other pass
WAY dirty, OP clean or clean and        Write-back entry taken as for a dirty
invalidate                              SLC victim. WAY marked clean (clean) or
                                        invalidated (clean and invalidate),
                                        finished after the write-back's Comp
======================================  ========================================

An invalid way is finished before the lock is looked at, because tags change
only at P3 and an invalid way holds nothing that a flow in flight could still
make valid. A release that falls between the launch and P3 is remembered, so
a command that meets it is launched again at once. The command never waits
for a tracker, so it cannot deadlock with traffic.

A pass that finds WAY locked keeps the line address that th_slc returned for
WAY, and from its P3 until the command finishes P0 does not launch an
ingress request to that line. The request waits at the ingress head, and
the requests behind it wait too. Replays, woken waiters and unparked passes
still launch, so the transactions already on the line run to the end and no
new one joins them. None of them needs a request that is held, because a
held request could only join the line behind them. A later pass that finds
WAY locked again replaces the address, and the hold is cleared by the finish
and by reset.

The wait is bounded as follows. Each transaction on the line holds it for at
most 160 cycles (H in interface section 7.3), and the next one is woken and
launched within 40 more. When C clusters keep at most one request each to
the line, at most C requests, one SF victim tracker and one write-back entry
are on it when the hold is set. After they drain, one more SF victim tracker
can lock WAY, since the SF entry it removes cannot return while the line is
held, and a dirty line can wait for one write-back entry. The command
therefore commits within 200 (C + 4) cycles of the write that starts it, and
the line hold lasts at most that long. A write-back then waits at most H for
a downstream entry and takes at most H more to its Comp, which gives the
BUSY bound of interface section 8, 200 (C + 4) + 320 cycles. The
maint_busy_line test checks this bound.

A command that finds no write-back entry is given the next one. From the P3
of that pass until the P3 of a later pass of the command with another
outcome, every other pass sees no entry free and parks on the write-back
list, and the command's own passes do not wait behind passes parked there.
The next release therefore leaves an entry that only the command can take,
so the wait for an entry is a single release under any traffic, even with
dirty SLC victims made in every cycle. A later pass that meets a locked way
or a tag error ends the rule, so the victims of transactions on the line are
never held behind the command. Passes parked meanwhile are woken by each
release, and the command's own entry is released in turn.

A pass that commits without a write-back reports the finish to th_regs at
its P3. A pass that takes a write-back entry marks the take for th_mem, and
th_trk_maint waits in its drain state. th_mem follows the write past the
release of its pool entry to the end of its downstream entry, when the
subordinate's Comp has been received and the data sent, and reports it one
cycle later. th_regs registers the finish, so BUSY clears and
IRQ_STATUS.MAINT is set two cycles after the report, which maint_busy_wb
checks at the ports. The line hold ends at the commit. The write-back entry holds the line address in th_hazard until
the subordinate has accepted the write and the data has been sent, and its
data is read from the data bank ahead of any later write to the way. A
request that passes after the command therefore sees the new SLC state and waits
for the write-back like behind any SLC victim. The entry made by a clean
records WAY, because its line stays there. The way is then locked until the
write has left, so no other line can take it, and an SF victim tracker of the
line, which marks the copy dirty at P3, waits behind the entry.

3. Plans and Data Path
======================

The P3 decision writes a plan into the tracker: the steps still to run and
what each waits for. The steps are snoop, downstream read, downstream write
(with or without DWT), persist CMO and its two subordinate responses, SLC
data read, SLC data write, atomic compute, each response to the requester
(first, last, CMO and Persist), wait for write data, wait for CompAck and
the stash snoop of WriteUniqueFullStash. Each step has a
scheduler that picks ready entries round-robin, one per resource per cycle.
A scheduler registers the index it picks, and th_trk_store reads the
entry's request copy at the pick, so the copy arrives in the next cycle with
the registered index.
The entry's own fields are read from the index in the next cycle, when the
command is offered. The held entry is left out of the next pick, so an entry
whose command is taken is not offered again before its step has cleared.
The held entry is kept as the registered one-hot grant, and its ready bit
is read through that mask, so no index decoder or 128-way multiplexer lies
between a pick's flops and the store's read address or the P0 choice. An
entry that stops being ready while it is held (a cancelled write drops its
write steps) is dropped without issue, and a new pick is made. A deferred
snoop keeps its opcode, targets, RetToSrc and DoNotGoToSD in the tracker and
takes its line and QoS from the request copy, because it never forwards.

The steps, the subordinate error and the WriteDataCancel and dirty-snoop
flags of each tracker are kept in th_trk_steps inside th_trk_table, which
also derives each scheduler's ready vector from them. A P3 pass loads the
steps of its plan, and the completion events of the same cycle act on the
loaded steps. Any Comp from th_mem clears the downstream write step and any
ReadReceipt clears the downstream data step, because th_mem reports a Comp
only for a DWT write and a ReadReceipt only for a DMT or separate read
(see the downstream events below). Assertions check both.

A tracker whose plan is empty is picked round-robin and its index
registered. In the next cycle it frees itself, releases its hazard entry and
clears its line buffer. The buffer is cleared on every free, not only when
the tracker owned its line, because a flow answered with an error may still
have taken write data.

Two plan rules carry correctness. At P3 the SLC dirty bit is set on every
SLC copy that the plan may update with snooped dirty data (the SF victim's
SLC copy, the DCT fallback target), even if the snoop later returns clean,
at the cost of at most one redundant write-back. A copy-back plan decides on
the state in its data: with state I an existing SLC copy keeps its data
and a newly allocated way is filled by a downstream read before it is
written, so an allocated way never receives leftover bytes.

Allocating reads and writes follow the copy-back rules for the victim, the
locked ways and the write-back entry. The new way is written from the line
buffer once every data source has arrived. An allocating read takes memory
data through the slice, so CompData and the SLC write carry the same line.
An allocating partial write reads memory as well, while a full or zero write
does not. A memory read answered with an error leaves every poison bit set
in the line buffer, so the way is written poisoned and th_mem logs the
error.

A full write (WriteUniqueFull, WriteNoSnpFull or WriteUniqueFullStash) that
sends no snoops writes a dirty SLC copy without reading it first, because the
requester supplies every byte. When snoops are sent the copy is read, so that
a cancelled write still puts snooped dirty bytes over a whole line.

Zero writes fill the line buffer with zeros at requester rank at P3.

A write whose data is replaced by WriteDataCancel keeps its responses and
drops its SLC and downstream write steps once every snoop is answered,
unless a snoop returned dirty data, which is then written as planned. A way
filled at the pass is still written whole, and a memory read is added for it
when the plan has none. A RespErr of DERR or NDERR in a subordinate's
CompData, Comp, ReadReceipt, CompCMO, Persist or CompPersist is kept per
tracker and replaces the planned RespErr of the CompData, the last response
and the CMO and Persist responses. The first response of a write is sent
before any downstream result and keeps its planned value.

A combined write-plus-CMO runs the plan of its plain write (WriteNoSnp,
WriteUnique, WriteBackFull or WriteCleanFull) with maintenance steps added
at P3. The plans are given in the following table.

=========================  ==================================================
Request                    Plan added to the write plan
=========================  ==================================================
CleanSh and CleanInv       A CompCMO step. It waits for the write's own
forms                      responses, the write data and every SLC or
                           downstream write of the plan
WriteBackFullCleanInv      Also SnpCleanInvalid to every other cluster, in
                           write-back snoop mode, and the SF entry removed.
                           When another cluster is the owner, the copy-back
                           data is written whatever its state, so that a
                           clean or I state cannot drop the owner's dirty
                           bytes
Copy-back CleanSh and      When the SF does not list R or records another
CleanShPerSep forms        owner, SnpCleanShared to every other cluster the
                           SF lists, in write-back snoop mode, as for
                           CleanShared or CleanSharedPersistSep. The
                           copy-back data mode is set to none and the
                           copy-back's own SLC or downstream write is
                           dropped, so a write is made only for dirty snoop
                           data (and a dirty SLC copy for CleanShPerSep).
                           Bytes that R enables are merged over it in the
                           line buffer at requester rank
CleanShPerSep forms        The SLC copy is invalidated at P3. A dirty copy is
                           read into the line buffer at SLC rank and the
                           merged line is written down, with DWT under the
                           usual rule. A copy-back that would have written
                           the SLC copy writes down instead. Then the persist
                           steps below, with CompCMO as the CMO response
CleanSharedPersist,        SnpCleanShared to every other cluster in
CleanSharedPersistSep      write-back snoop mode with no SLC way, so dirty
                           snoop data is written down. The SLC copy is
                           handled as for the CleanShPerSep forms. Then the
                           persist steps, with Comp as the CMO response
=========================  ==================================================

The persist steps are five: send CleanSharedPersistSep, wait for S's
CompCMO, wait for S's Persist, the CMO response and the Persist response.
CompPersist from S clears both waits. The downstream scheduler issues the
persist CMO as its own command (opcode CleanSharedPersist) once every data
step and write step of the plan has finished, so a write that the slice
sends has had its data flit reported sent and a DWT write has had S's Comp.
A plan whose copy-back or snoops bring no dirty data sends the persist CMO
alone. The CMO response waits for the persist CMO to leave, S's CompCMO and
the write's responses. The response scheduler sends it as CompPersist when
S's Persist has already arrived and then drops the Persist response.
CleanSharedPersist has no Persist response, and its Comp also waits for
S's Persist. The flows do not depend on the line's subordinate. A DDR
subordinate answers CleanSharedPersistSep like a persistent-memory one.

A plan that reads a dirty SLC copy for a persist form sets ``keep_write``,
because the copy has been invalidated and a WriteDataCancel from the
requester must not drop the write that carries it.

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

A tracker hands th_mem one command per downstream step. The command opcode
sets what goes down, as given in the following table. The DMT and DWT flags
select the requester as ReturnNID, and ReadNoSnpSep always names the
requester.

=======================================  ======================================
Command opcode                           Downstream request
=======================================  ======================================
ReadNoSnp, ReadNoSnpSep                  The same read
WriteNoSnpFull, WriteNoSnpPtl            The same write
CleanSharedPersist,                      CleanSharedPersistSep
CleanSharedPersistSep
=======================================  ======================================

Every command takes its own downstream entry, so the persist CMO of a
combined write never shares the write's entry. Both report to the same
tracker, which issues the persist CMO only after the write has been
accepted.

th_mem reports progress to the owning tracker on three event ports: one for
subordinate responses and CompAck, one for read data written to the line
buffer and one for write data granted on tx_dat. The response kinds are Comp
(for DWT writes), CompCMO, Persist, CompPersist, ReadReceipt (for DMT and
ReadNoSnpSep) and CompAck, each with its RespErr. DBIDResp, every event of a
write-back entry, the Comp of a write that the slice sends and the
ReadReceipt of a read whose data comes to the slice stay inside th_mem. A
tracker frees before those two can arrive, and a reused tracker would take
them as its own. A tracker running a persist flow therefore sees
CompCMO and Persist as separate events, or one CompPersist, and chooses among
Comp, CompCMO, Persist and CompPersist to the requester from them.

A write that the slice sends counts as accepted only when th_dat_tx reports
its data flit sent, two cycles after the tx_dat grant, and not at th_mem's
grant event. A response that waits for the write (the Comp of a clean CMO,
CleanUnique or AtomicStore) therefore never reaches the link before the data
flit does.

The downstream step of a tracker clears when th_mem takes its command into
the request register, which can be many cycles before a tx_req credit lets
the flit leave. th_mem therefore also reports, by tracker index, the cycle
in which a tracker's request flit is on tx_req. The report is registered at
the unit boundary, and th_trk_steps keeps one bit per tracker from the
command to that report. RespSepData waits for the bit to clear, so it never
reaches tx_rsp before its ReadNoSnpSep has left on tx_req. No other response
needs the bit, because every other response that follows a downstream
request also waits for a subordinate response or a data flit that cannot
come before the request has left. Assertions check that a tracker has at
most one request between th_mem and the link and never frees while one is
there.

Errors from the write-back pool, from subordinate responses and from
subordinate data leave th_mem on three lanes, so errors that fall in one
cycle are all logged. A response or data error leaves two cycles after its
flit reaches th_mem, with the line address read from the entry rows (section
3.11). A pool error leaves from flops in the cycle after the read data,
because the check-bit decode of a macro read is too long to reach th_regs in
the same cycle.

3.1 Line buffer storage
-----------------------

th_dbuf holds one 64-byte line per tracker, 128 lines in the full build and
32 in the reduced build. The line data sits in 1R1W register-file macros
behind the two-port RAM wrapper ``th_ram_1r1w``, and only the merge state of
each byte is kept in flip-flops. The ASAP7 register files (fakeregfile_128x64,
64x64 and 32x46) have a write mask of one bit per data bit (``wmask_in`` in
the platform LEF and liberty views), so every write is a masked write of
exactly the bytes it wins and no word is ever read back to be merged. The
single-port fakeram macros have no mask and are not used by th_dbuf.

A macro has one write port and one read port, and the buffer has two of
each. The data is therefore split by writer into two planes, and each plane
is kept twice, once per read port:

* The receive plane holds what write port 1 brings from rx_dat (requester
  write data, snooped data and memory data).
* The SLC plane holds what write port 2 brings (SLC read data and atomic
  results).

A write goes to both copies of its plane with the same mask, in the same
cycle. Every port therefore owns its macros, and there is no bank conflict
inside th_dbuf. A row is 640 bits in ten 64-bit lanes. Lane ``w`` (0 to 7)
holds word ``w``, lane 8 holds one poison bit per byte, which repeats the
poison bit of the word the byte arrived in, and lane 9 holds one even parity
bit per byte over its eight data bits and its poison bit. All three are
written under the same byte mask. The arrays are given in the following
table, where plane 0 is the receive plane and copy 0 serves read A.

==============================  ======  ======  =====================  =====================
Instance                        Writer  Reader  Full build             Reduced build
==============================  ======  ======  =====================  =====================
``g_copy[0].g_plane[0].u_ram``  Port 1  Read A  128 x 640, 10 of       32 x 640, 14 of
                                                fakeregfile_128x64     fakeregfile_32x46
``g_copy[1].g_plane[0].u_ram``  Port 1  Read B  Same                   Same
``g_copy[0].g_plane[1].u_ram``  Port 2  Read A  Same                   Same
``g_copy[1].g_plane[1].u_ram``  Port 2  Read B  Same                   Same
Total                                           40 macros, 327,680     56 macros, 81,920
                                                bits, about 11,000     bits, about 4,600
                                                um2                    um2
==============================  ======  ======  =====================  =====================

``th_ram_1r1w`` is the two-port wrapper beside ``th_ram_sp``. Its ports are given in
the following table. Writes change only the bits whose mask bit is set. A
read returns the row in the cycle after ``i_rd_en`` only. A read of the row
that is written in the same cycle returns unknown data in every bit whose
mask bit is set and the old data elsewhere, because the macro views give no
read-during-write behaviour.

=============  ==========  ==========================================
Port           Width       Meaning
=============  ==========  ==========================================
i_clk          1           Drives both the read and the write clock
i_wr_en        1           Write the masked bits of i_wr_addr
i_wr_addr      log2 DEPTH  Write row
i_wr_mask      WIDTH       Bit write enables, active high
i_wr_data      WIDTH       Write data
i_rd_en        1           Read i_rd_addr
i_rd_addr      log2 DEPTH  Read row
o_rd_data      WIDTH       Row read, valid in the cycle after i_rd_en
=============  ==========  ==========================================

Without ``TH_ASAP7_MACROS`` the wrapper is a behavioural array, which
Verilator and Icarus simulate, and which returns X in the written bits of a
same-row read. With it, an array over 4,096 bits is tiled from the register
file with the least area including the 2 um placement halo on every side,
then the fewest macros. The footprints with halo are 465, 396 and 210 um2
for 128x64, 64x64 and 32x46, so 128 rows use 128x64 and 32 rows use 32x46.
The reduced build thus takes 56 small macros rather than 40 of 64x64 with
half their rows unused, at half the area. The pins map as rclk and wclk to
``i_clk``, ren_in, raddr_in and rdata_out to the read side and wen_in,
waddr_in, wdata_in and wmask_in to the write side, all active high.
Black-box stubs ``syn/fakeregfile_*.v`` carry the LEF pin names for
synthesis, and ``syn/config.mk`` adds their LEF and liberty files to
ADDITIONAL_LEFS and ADDITIONAL_LIBS. Note that the platform's own Verilog for
these macros declares a one-port pin list that does not match the LEF, so it
is not used. The simulation models in ``dv/macros/`` use the LEF pins, return
random data in the written bits of a same-row read and random data in any
cycle after no read, and let a testbench flip a stored bit.

3.2 Merge state
---------------

Every byte holds a two-bit rank code in flip-flops, and every line holds three
flags: a memory flag, a requester source and a full flag. The codes of all
lines are read by a one-hot decode of the line index and an AND-OR across the
lines, which costs far fewer cells than a multiplexer tree on the binary
index. The rank codes are
given in the following table. A higher code wins.

====  ======================================  ===============================
Code  Byte holds                              Plane read
====  ======================================  ===============================
3     Requester data: write data, zero fill   Given by the requester source
      or atomic result
2     Snooped data                            Receive plane
1     SLC data                                SLC plane
0     Memory data if the memory flag is set,  Receive plane, or none
      otherwise nothing
====  ======================================  ===============================

A byte is valid when its code is nonzero or the line's memory flag is set.
Code 0 stands for both memory data and an empty byte, which is exact because
memory data always arrives as a whole line, so once the flag is set no byte
is empty. Because the plane follows from the code, port 1 never carries SLC
rank and port 2 carries only SLC and requester rank.

The requester source is one of none, receive plane (write data on port 1),
SLC plane (an atomic result on port 2) or zero. A zero source stands for code
3 in every byte, whatever the code flip-flops hold, so a zero fill changes
only the line flags. A line takes requester bytes
from one source only, because atomic write data goes to the operand store in
th_atomic and a zero write carries no data flit. The full flag is set when
every byte is valid and drives ``o_full``.

3.3 Writes and the byte merge
-----------------------------

A source takes a byte when the byte's enable is set and the byte is either
not valid or holds a rank no higher than the source's. A later write of equal
rank therefore replaces an earlier one. When both write ports name the same
line in one cycle, a byte that both would take goes to the higher rank, and
port 1 wins a tie. Ranks are compared on arrival, so the stored line is the
same in any arrival order.

A write runs in three stages:

* W0, the cycle the write is presented. The line's codes and flags are
  selected by the line index, the take mask is formed and the new codes and
  flags are written to the flip-flops at the end of the cycle. Each code bit
  keeps its value, takes port 1's new line or takes port 2's new line, and
  reset and clear fold into those three selects, so every code bit is one
  AND-OR cell and a flip-flop. The full flag is formed beside the take
  mask rather than from it, because a byte enabled at a rank above memory
  is valid after the write whether it is taken or already holds a higher
  rank. Data, poison (spread to one bit per byte), take mask and line index
  are registered.
* W1. Parity is formed, and both copies of the writer's plane are written at
  the line's row with the take mask spread to bit enables. A write that
  takes no byte writes no macro.
* W2. The data and poison of W1 are kept one more cycle for the read bypass
  of section 3.4.

The sources are given in the following table.

=====================  ====  =========  =========================================
Source                 Port  Rank       Action
=====================  ====  =========  =========================================
Requester write data   1     Requester  Takes its enabled bytes. Sets the
                                        requester source to receive plane
WriteDataCancel        None  None       th_dat_route presents nothing, so
                                        snooped bytes already taken stay
Snooped data           1     Snoop      Takes its enabled bytes
Memory read data       1     Memory     Takes every empty or memory byte. Sets
                                        the memory flag
SLC read data          2     SLC        Takes every byte not held at requester
                                        or snoop rank
Atomic result          2     Requester  Takes the bytes of the result window.
                                        Sets the requester source to SLC plane
Zero fill              None  Requester  Flip-flops only: the requester source
                                        becomes zero, which reads as code 3 in
                                        every byte. No macro is written
=====================  ====  =========  =========================================

A partial write never needs the bytes it does not write, because the mask
leaves them untouched in the macro, and the bytes it does not win stay under
a higher rank in the flip-flops. Poison and parity follow their bytes under
the same mask, so a byte that is later overwritten by a clean source loses
its poison.

Atomic write data never enters the buffer. It goes to the operand store in
th_atomic, which reads the old line on read B once every lower source has
arrived, takes InitialData from it and writes the result on port 2.

3.4 Reads
---------

A read runs in three stages:

* R0, the cycle the read is presented. The line index is registered, with
  its one-hot decode for the code select.
* R1. Both planes' copies for the port are read at the line's row. The
  line's codes and flags are selected by the line index and turned into four
  bits per byte (valid, SLC plane, zero, bypass), which are registered.
* R2. Each byte is taken from the receive plane, the SLC plane or the W2
  copy of its plane, and is driven as zero when it is not valid or is a
  zero-fill byte. A word is poisoned when any valid byte of it, other than a
  zero-fill byte, carries poison or fails its parity check. Data, byte
  enables and poison are valid in this cycle only.

A read presented in cycle N returns every write and zero fill presented up
to and including cycle N, and none presented later. In R1 the flip-flops
already hold a write presented in cycle N, while its data is written to the
macro by W1 in the same cycle as the R1 macro read. When R1 meets a W1 of the
same line, the bytes of that W1's take mask in its plane are marked bypass,
and R2 takes them from the W2 copy instead of the macro. The result is
therefore exact whatever the macro returns on a same-row collision. A read
of a line that is cleared or zero-filled in the same cycle is not allowed.

Parity is checked at R2 on every valid byte read from a macro (not on zero
fill or bypass bytes, which never came from a macro). A failing byte
poisons its word, and the error port reports the read, with one lane per
read port (lane 0 for read A, lane 1 for read B), as given in the following
table. Both lanes can report in one cycle. A flipped bit is therefore never
passed on with fresh check bits. th_dbuf holds no line address, so the error
carries the line index, which is the tracker index.

===========  ===========  =================================================
Port         Width        Meaning
===========  ===========  =================================================
o_err_valid  2            The lane's read failed parity in at least one
                          valid byte. Asserted for one cycle, in the cycle
                          its data is valid (N+2 for a read presented in
                          cycle N)
o_err_trk    2 x TRK_W    Line of the lane's failing read
===========  ===========  =================================================

3.5 Ports
---------

th_dbuf takes every port in every cycle and has no back-pressure signal. The
ports are given in the following table, where cycle N is the cycle the port
is valid.

==================================  =========  =================================================
Port                                Direction  Timing
==================================  =========  =================================================
i_clear_valid, i_clear_trk          In         Empties the line. o_full and reads presented
                                               from N+1 see it. Never meets a write or zero
                                               fill of the same line
i_zero_valid, i_zero_trk            In         Zero fill. o_full is high from N+1 and reads
                                               presented from N+1 see it. Never meets a write
                                               to the same line
i_wr1_valid, i_wr1                  In         Port 1 write (``dbuf_wr_t``). Reads presented
                                               from N and o_full from N+1 see it
i_wr2_valid, i_wr2                  In         Port 2 write, same timing
i_rda_valid, i_rda_trk              In         Read A (tx_dat)
o_rda_data, o_rda_be, o_rda_poison  Out        Line, bytes valid since the clear (zero where
                                               not valid) and word poison, valid in cycle N+2
                                               of the read and not held
i_rdb_valid, i_rdb_trk              In         Read B (SLC write data, atomic old line)
o_rdb_data, o_rdb_be, o_rdb_poison  Out        As read A
o_full                              Out        Per line, every byte valid. Registered
o_err_valid, o_err_trk              Out        Parity error per read port, valid with its
                                               data in cycle N+2 (section 3.4)
i_alloc                             In         Per line, the line is allocated in this
                                               cycle. Used by assertions only
==================================  =========  =================================================

The read latency is two cycles. The units that read the buffer, and
th_home, meet it as given in the following table.

============  ====================================================================
Unit          Timing
============  ====================================================================
th_dat_tx     A granted flit passes a header stage before the payload stage, so
              the payload stage meets the read data two cycles after the grant.
              A grant needs a credit beyond the flits in both stages. The
              write-back pool is read at the grant, because th_mem frees the
              entry then, and its data is held in the header stage (520
              flops). o_sent is raised two cycles after the grant
th_slc_data   A stage sits between the write issue and the encode stage, so a
              write reaches the RAM three cycles after issue. A read waits
              only while an earlier write to its set and way has not reached the
              RAM, or while the write stage writes its bank in the cycle of the
              read. o_wr_done is raised in the cycle after the RAM write
th_atomic     The old line arrives two cycles after the read is granted. The
              execute head and slot pass through one more register to meet it,
              and the result queue holds eight entries
th_home       Builds i_alloc from the request and internal allocations of
              th_ingress, and holds the atomic wait guard of section 3.6
============  ====================================================================

3.6 Port sharing
----------------

Inside th_dbuf no port waits. th_home shares the ports as follows:

* Port 1 carries the rx_dat head flit one cycle after it leaves the receive
  buffer, from a cluster through the output register of th_dat_route or
  from a subordinate through the inbound register of th_mem. One flit
  leaves the buffer per cycle, so the two never meet.
* Port 2 carries SLC read data, which cannot be stalled, ahead of the atomic
  result, which waits in th_atomic's result FIFO.
* Read B serves the SLC write ahead of the atomic old-line read, which holds
  its request.

An atomic request that has waited 4 cycles for port 2 or read B sets the
guard in th_home. While it is set, th_home drives the P0 data block to the
tracker and the scheduler's data command ready low, so no new SLC data
command enters th_slc_data. The guard clears in the first cycle in which no
atomic request has waited 4 or more cycles. The queue then holds at most 8
commands, each issues within 3 cycles of reaching its head, and the last
read reaches port 2 two cycles later, so an atomic waits at most 4 + 24 + 2
= 30 cycles. th_home asserts that no atomic request waits 32 cycles.

3.7 Clear and allocation
------------------------

The tracker clears a line when it releases the tracker, by the clear port. A
clear resets the line's codes and flags in the flip-flops and writes no macro,
because bytes left in the macros are never selected while their codes are 0
and the memory flag is clear. A W1 write still in flight for the line lands
harmlessly, and it cannot be bypassed into a read because a clear never
meets a read or write of its line. A line is therefore empty before its
tracker is allocated again. th_home sets ``i_alloc`` for the tracker of a
request accepted at P0 and for the SF victim tracker of a P3 commit. The
victim tracker is either taken from th_ingress at P3 or is a freed tracker
held for a pass parked on trackers, which is never taken from th_ingress, so
the P3 commit and not the take marks the line. th_dbuf
asserts that a line named by ``i_alloc`` has every code 0, no memory flag and
no requester source, or is cleared in the same cycle. An assertion-only
allocated bit per line also checks that every write and zero fill names an
allocated line.

3.8 Cost
--------

The per-unit limit for th_dbuf in make synth is 50,000 cells, with the
flip-flops counted among the cells and the macros counted apart. Most of the
cells hold and select the merge state. The 4,096 code bits of the reduced
build take one flip-flop and one AND-OR cell each, and each of the four code
selects (two write ports, two read ports) is an AND-OR of 128 bits across 32
lines. The W1 and W2 registers, the parity trees and the byte select make up
most of the rest.

th_dbuf was synthesized alone with ``syn/synth.sh`` at the reduced size,
with ``SYN_PARAMS="-G NUM_TRACKERS=32"``. The results are given in the
following table. The slacks are pre-placement estimates at the slow corner
with the port budgets of ``syn/constraints.sdc``.

========================================  =============
Result                                    Reduced build
========================================  =============
Cells, macros included                    38,048
Flip-flops                                6,918
Register-file macros                      56 (32x46)
Worst slack, flip-flop to flip-flop       +1,162 ps
Worst slack, input port to flip-flop      +386 ps
Worst slack, flip-flop to output port     +563 ps
========================================  =============

The worst path runs from the line index of a write port through the code
select and the rank compare to the take mask. The full build holds 16,384
code flip-flops and selects among 128 lines, and it has no cell limit. It
has not been synthesized alone since the full flag was moved beside the take
mask. Before that change it took 105,691 cells and 40 macros (128x64), and
its worst slack was +16 ps.

3.9 Worked examples
-------------------

The SLC read hit is given in the following table, where cycle 0 is the cycle
the request flit is valid on rx_req. The same flow with one line per cycle
behind it keeps every stage busy, because each stage holds one line and every
port owns its macros.

=======  ================================================================
Cycle    Step
=======  ================================================================
0 to 8   Receive buffer, head decision and allocation, th_tracker's
         slot, P0 to P3, the data command queue, data bank read and
         SECDED, as in section 6
9        SLC data on port 2, W0. Codes become 1, the line is full
10       W1, both SLC plane copies written. The CompData scheduler picks
         the tracker
11       th_dat_tx grants CompData and presents read A (R0)
12       R1, macro read of row k in both planes' A copies
13       R2, bytes selected, flit formed in the payload stage
14       CompData valid on tx_dat
=======  ================================================================

A WriteUniquePtl on tracker k with SnpRespDataPtl from the owner is given in
the following table. R writes bytes 16 to 47 and the owner returns dirty
bytes 0 to 31. The line is written down as WriteNoSnpPtl because o_full
stays low. Cycle a is the cycle R's data is on port 1, and cycle d is the
cycle th_dat_tx grants the write data flit to S.

=====  ================================================================
Cycle  Step
=====  ================================================================
a      NonCopyBackWrData on port 1, W0. Bytes 16 to 47 are empty and
       taken at code 3. Requester source becomes receive plane
a+1    W1 writes the receive plane at row k with mask bytes 16 to 47.
       SnpRespDataPtl on port 1, W0. Bytes 0 to 15 are taken at code 2.
       Bytes 16 to 31 hold code 3 and are not taken
a+2    W1 writes the receive plane at row k with mask bytes 0 to 15.
       A flit for another tracker can be on port 1 in W0
d      th_dat_tx grants the flit and presents read A (R0)
d+1    R1. Bytes 0 to 47 select the receive plane, bytes 48 to 63 are
       not valid. Another line can be in R0
d+2    R2. Data holds snooped bytes 0 to 15 and R's bytes 16 to 47,
       byte enables 0 to 47
d+3    Data flit valid on tx_dat
=====  ================================================================

In the other order the snoop takes bytes 0 to 31 at code 2, and R's flit
then takes bytes 16 to 47 because code 3 beats code 2, so the mask writes
R's bytes over the snooped ones and the line is the same. If R sends
WriteDataCancel, nothing is written and the line holds the snooped bytes 0
to 31. An SLC copy on port 2 in any of these cycles takes only the bytes
still at code 0, in its own plane. If d were a+1, R1 would meet the W1 of
the snooped bytes, and R2 would take bytes 0 to 15 from the W2 copy.

3.10 Assertions
---------------

The assertions of th_dbuf and its wrapper are given in the following table.

=========================  =====================================================
Assertion                  Checks
=========================  =====================================================
a_clear_alone              A clear never meets a write or zero fill of its line
a_zero_alone               A zero fill never meets a write to its line
a_port_rank                Port 1 carries no SLC rank, port 2 only SLC and
                           requester rank
a_memory_whole_line        A memory write has every byte enable set
a_one_requester_source     Requester bytes come from one source per line
a_read_not_cleared         No read meets a clear or zero fill of its line
a_alloc_empty              An allocated line holds no valid byte
a_full_matches_codes       The full flag of a write equals the one formed
                           from its new codes and memory flag
a_write_allocated          Writes and zero fills name allocated lines
a_index_range              Line indices stay below NUM_TRACKERS
a_addr_range               ``th_ram_1r1w`` addresses stay below DEPTH
c_read_meets_write         Cover: R1 meets W1 of the same line
=========================  =====================================================

The unit testbench (``tb_th_dbuf``) runs against a byte model with every
arrival order of memory, SLC, snooped (full and partial) and requester data,
cancelled writes, zero fill, poison, parity flips in the RAM arrays (with
errors on both reads in one cycle) and reads in the cycle of a write. It runs on the behavioural arrays and on the macro
mapping with the collision models, at 32 lines (32x46) and 128 lines
(128x64).

3.11 Downstream table and write-back pool
-----------------------------------------

th_mem holds the 64 downstream entries, and the write-back pool sits inside
it as a unit of its own, th_mem_pool. th_mem keeps the request issue, the
inbound decode, the write data offer and the events to the trackers.
th_mem_pool keeps the pool entry states and line addresses, the free pool
entry and write-back write picks, the line storage with its SECDED codec and
the pool error lane. Every choice among the entries of either is registered
and acted on in a later cycle, and every input of the tx_req link
transmitter comes from a flip-flop. The picks are given in the following
table.

==================  ===================================  ==============================
Pick                Chooses among                        Used in a later cycle by
==================  ===================================  ==============================
Free entry          Entries not valid                    The request issue, as TxnID
                                                         and row address
Free pool entry     Pool entries in FREE                 The P3 take (``o_wb_idx``)
Write-back write    Pool entries in READY                The request issue, with the
                                                         entry's line address
Write data offer    Entries with their DBID and data     ``o_dat_valid`` and
                    not yet offered                      ``o_dat_hdr`` to th_dat_tx
==================  ===================================  ==============================

A registered pick is held until it is used, and the next pick passes over
the held entry, so no pick depends on a grant of its own cycle. An entry
freed in a cycle joins the picks one cycle later. ``o_wb_avail`` is asserted
only when a pool entry is left for a take in the next cycle, counting the
take of the present cycle, so two P3 takes in a row never meet an empty
pool.

The request issue takes a tracker command or a write-back write, one per
cycle, in round-robin order. It writes the entry and loads the request
register that feeds th_link_tx. The ReturnTxnID of a slice-bound request is
the command's tracker field, or 0xC0 plus the registered write-back pick,
which the write-back command carries. Both reach the same 8-bit select that
the requester's ReturnTxnID already passes. A new request enters the register only when
it is empty or when its request leaves on a link credit, so requests leave
in the order they were issued. A command accepted in cycle N reaches tx_req
in cycle N + 2 at the earliest.

Subordinate responses (``i_rsp``) and read data (``i_dat``) are registered
as they enter th_mem, and the entry lookup, the events, the line buffer write
and the error detection all work from these registers. No path therefore
runs from an input port of th_mem to an output port, and the line buffer
merge in th_dbuf starts from a flip-flop. A flit reaches the tracker and the
line buffer one cycle after it leaves its receive buffer. th_dat_route
registers cluster data and its events in the same way, so the relative
timing of a line buffer write and its event is kept.

The entry fields that are written once at issue and read only by the write
data offer and the error lanes form a 67-bit row: line address, target,
QoS, tracker, pool entry, write-back flag and partial flag. The row is kept
in two copies behind ``th_ram_1r1w`` (two fakeregfile_64x64 each). Copy A is
read for a response error and copy B for a data error, each in the cycle
after its flit enters th_mem, and the offer pick reads whichever copy is
idle. Only an error on both lanes in one cycle holds the offer pick for that
cycle. The offer
presents its row from the RAM output in the next cycle and copies it into
the offer register if th_dat_tx does not take it, because an error lookup
can read the same copy while the offer waits. Everything that an inbound
flit or a pick needs in its own cycle stays in flip-flops: valid, responses
wanted and received, tracker, write-back and DWT flags, the subordinate's
DBID and the offered and error flags.

The pool storage is a ``th_ram_1r1w`` of WB_ENTRIES rows of 584 bits
(13 fakeregfile_32x46). The SLC victim data is encoded and written in the
cycle it arrives, and th_dat_tx reads the pool on the other port at its
grant, so a fill never waits. A row is never read while it fills.

A read whose data comes to the slice is logged once, at the data. A
ReadReceipt error that arrives before the data or in the same cycle is held
with the entry and logged with the data, and a ReadReceipt error after good
data is logged at the receipt.

A pool entry is released when its data is sent, before the subordinate's
Comp. The entry taken by a set/way command is marked at the take, and th_mem
keeps the pool entry and then the downstream entry that carries it in two
registers, so that it can report the end of that downstream entry to
th_trk_maint (section 2.6). One command runs at a time.

th_mem was synthesized alone with ``syn/synth.sh`` at the reduced size, with
``SYN_PARAMS="-G WB_ENTRIES=16 -G NUM_TRACKERS=32"``. The results are given
in the following table, where the cells include th_mem_pool and the macros.
The slacks are pre-placement estimates at the slow corner with the port
budgets of ``syn/constraints.sdc``, so a path between units meets the same
budget on both sides.

========================================  =============
Result                                    Reduced build
========================================  =============
Cells, macros included                    26,723
Cells in th_mem_pool                      10,075
Flip-flops                                4,048
Register-file macros                      17
Worst slack, flip-flop to flip-flop       +913 ps
Worst slack, input port to flip-flop      +467 ps
Worst slack, flip-flop to output port     +226 ps
Worst slack, input port to output port    +256 ps
========================================  =============

The worst path runs from the pool macro through the SECDED decode to the
pool error lane. The input to output paths left are the P3 take
(``i_wb_take`` to ``o_wb_avail``), the tx_dat grant (``i_dat_ready`` to the
accepted event and the write-back release) and the node ID copied into the
data headers and error records, each a few gates. Synthesis leaves no
array of th_mem in flip-flops. The full size has not been synthesized alone
since the inbound registers and th_mem_pool were added.

3.12 Tracker size
-----------------

The request copies of the trackers sit in th_trk_store, a unit of its own
beside th_tracker, because the copies and their read ports alone would take
th_tracker past the per-unit limit of 50,000 cells. A copy is written when
th_ingress hands its request to th_tracker, or at P3 for a victim tracker. A
victim copy holds only the line, with the slice's own SrcID, TxnID 0 and QoS
0xF, which a deferred victim snoop sends as its FwdNID, FwdTxnID and QoS. The
copies are read through the nine ports given in the following table. Each
port takes a tracker index in one cycle and returns the fields in the next.

================  ===========================================  ==========================================
Port              Reader                                       Fields
================  ===========================================  ==========================================
Replay            Replay candidate (th_trk_table)              Whole request
Response          Response scheduler                           SrcID, TxnID, QoS
CompData          CompData scheduler                           SrcID, TxnID, QoS
Downstream        Downstream scheduler                         Line, SrcID, TxnID, QoS, ExpCompAck
SLC data          SLC data scheduler                           Line
Deferred snoop    Deferred snoop scheduler                     Line, SrcID, TxnID, QoS
Cancel report     WriteDataCancel error report (th_tracker)    Line, SrcID
Line buffer 0, 1  Parity error reports of the two line buffer  Line
                  read ports (th_tracker)
================  ===========================================  ==========================================

In the full build the copies hold 16,256 bits and are kept in register-file
macros behind ``th_ram_1r1w``. A macro has one read port and one write port,
and a request and an SF victim can be written in the same cycle. Every read
port therefore has a copy of its own for requests and, where it reads the
line, a second copy for victim lines. One flip-flop per tracker tells which
of the two holds the tracker. The replay copy holds the whole request (127
bits), the other request copies hold line, SrcID, TxnID, QoS and ExpCompAck
(62 bits), and the victim copies hold the line (42 bits), so the store takes
17 ``fakeregfile_128x64`` macros. A read of the tracker written in the same
cycle is not sent to the macro, whose output is then undefined, and the write
data held for one cycle is returned instead. The reduced build holds 4,064
bits, under the 4,096-bit limit, in one flip-flop array with nine read
multiplexers.

th_tracker and th_trk_store were synthesized alone with ``syn/synth.sh``, at
the reduced size with ``SYN_PARAMS="-G NUM_TRACKERS=32 -G
INTERNAL_TRACKERS=4 -G WB_ENTRIES=16 -G SF_SETS=512 -G SLC_SETS=256"`` (only
``NUM_TRACKERS`` for th_trk_store) and at the full size with no override. The
results are given in the following table. The slack is a pre-placement
estimate at the slow corner with the unit port budgets of
``syn/constraints.sdc``.

==================================  ==========  ==========  ============  ============
Result                              th_tracker  th_tracker  th_trk_store  th_trk_store
                                    reduced     full        reduced       full
==================================  ==========  ==========  ============  ============
Cells                               44,816      154,718     41,542        5,854
Flip-flops                          6,835       22,253      4,512         322
Register-file macros                0           0           0             17
Worst setup slack before placement  +122.7 ps   +60.8 ps    +892.3 ps     +351.9 ps
==================================  ==========  ==========  ============  ============

The P0 choice, the picks, the free pick and the internal tracker take start
at flip-flops, and each pick holds its entry as a one-hot mask (section 3).
The line buffer's full flags reach the downstream command opcode from a
flip-flop copy, because the input-to-output path (``i_dbuf_full`` to
``o_mem_cmd``) missed by 13.1 ps after global routing in ``make pnr``. A
write's data steps end before its pick, so the copy equals the flag when the
command is sent, and ``a_mem_write_full_settled`` checks it. The reduced
column was taken after that change. Its closest path runs from the SF
presence of the P2 pass through the decision into a flip-flop
(``i_sf_p2_presence``, +122.7 ps), and the closest port-to-port path is the
SLC data block into the P0 valid (+184.4 ps). The full column was taken
before the change, when the closest paths were the full flag into the
opcode (+60.8 ps), the data command queue's hold into the P0 valid
(+190.4 ps) and th_hazard's victim wait into the snoop command valid
(+191.5 ps). The closest path from a flop is the downstream pick into the
store's read index (``o_store_mem_trk``, +146.3 ps at the full size). The
th_tracker figures include th_trk_maint. The th_trk_store RTL has not
changed since its figures were taken.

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
choice.

The SLC data array is split into 16 banks by the low four set-index bits. A
bank holds 256 rows in the reduced build and 2,048 in the full build, which
is one macro deep in both (fakeram7_256x256 and fakeram7_2048x39), so the
bank read needs no row select inside the RAM wrapper. The read data of the
16 banks is selected by a one-hot AND-OR. Every data command, from P3 or
from the tracker's scheduler, is written into the data command queue before
it can issue, so no tracker path reaches a bank macro, th_dbuf or th_atomic
in the cycle of the command. The queue issues in order, at most one read and
one write per cycle, in different banks.

4.1 Array layout for testbench access
-------------------------------------

Testbenches read and flip the arrays through the behavioural array ``mem``
of each ``th_ram_sp`` or ``th_ram_1r1w`` instance. A tag set is held in bank ``set[1:0]`` at
row ``set >> 2``, and a data set in bank ``set[3:0]`` at row ``set >> 4``.
Every packed structure below lists its fields from the most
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
Write-back pool        ``u_mem.u_pool.u_ram.mem[row]``                  As SLC data. Written at the clock
                                                                        edge that ends a cycle with
                                                                        ``u_mem.u_pool.i_fill_valid`` set,
                                                                        at row ``u_mem.u_pool.i_fill``
=====================  ===============================================  ===================================

An SF entry is valid when its presence vector is nonzero. The tag is the line
address above the set index. A row written at P3 waits in its bank's row of
the write buffer (``u_array.wbuf_valid_r[b]``, ``wbuf_row_r[b]`` and
``wbuf_data_r[b]``) or, in the SLC only, in the spare row
(``u_slc.u_array.wbuf_spare_valid_r``, ``wbuf_spare_bank_r``,
``wbuf_spare_row_r`` and ``wbuf_spare_data_r``) until its bank is idle. A
check that reads a row must take the buffered copy when either holds that
row. The two never hold the same set. Once the slice has been idle for a few
cycles every buffer has drained.

4.2 Snoop command table
-----------------------

th_snoop keeps the fields of each tracker's snoop command in a table of one
68-bit row per tracker (opcode, line address, RetToSrc, DoNotGoToSD, QoS,
FwdNID and FwdTxnID), behind the two-port RAM wrapper ``th_ram_1r1w``. Every
snoop carries the row's FwdNID and FwdTxnID, so the multicast send stage
holds the whole row. A request's command writes the row with the request's
SrcID, TxnID and QoS. A victim command writes the slice's node ID, 0 and 0xF,
whether it is sent at P3 or deferred (section 3.12). The
full build's 128 rows take two fakeregfile_128x64 macros, and the reduced
build's 32 rows (2,176 bits) stay in flip-flops inside the wrapper. Every
command writes its row. The table is read once per cycle at most, and the
users are given in the following table in priority order.

=====================  =================  ===============================================
Reader                 Read when          Row held
=====================  =================  ===============================================
Forwarding send stage  An entry leaves    Taken from the table output in the next cycle,
                       the forwarding     then kept in flops while the stage waits for a
                       queue              credit
Multicast send stage   A tracker is       Taken from the table output in the next cycle,
                       granted            then kept in flops for the tracker's later flits
=====================  =================  ===============================================

A multicast grant waits in a cycle in which a forwarding entry reads the
table. This costs no flit, because multicast sends only while the forwarding
queue and stage are both empty. Apart from that, a multicast snoop is sent
with any credit in hand, so a partner that returns one credit at a time
still receives every snoop. A forwarding command that finds the queue
empty and the stage free goes straight into the stage with its fields, since
its row is written in that same cycle. A forwarding snoop therefore still
leaves on the cycle after its command, as in section 6. A command never
writes a row being read, because its tracker is idle and so is neither queued
nor pending.

4.3 Link receive buffers
------------------------

Each receive buffer holds 8 flits in plain registers (``th_fifo`` with
``REGISTER_SLOTS`` set) rather than an inferred memory, so synthesis finds no
array in it. The rx_dat buffer holds 8 data flits of 634 bits, which is
5,072 bits and more than the 4,096-bit limit for flip-flop arrays. It stays
in flip-flops because 8 rows would use a quarter of the smallest
register-file macro, and because the head flit is taken in the cycle it
becomes visible, a cycle before a macro read could return it.

th_dat_route steers the head flit in the cycle it is popped and registers
everything it sends to a cluster data sink (line buffer write, write data
and snoop data events, atomic operand and error responder data). Subordinate
data goes to th_mem unregistered and is registered there (section 3.11).
th_dat_route was synthesized alone with ``syn/synth.sh`` at the reduced size,
with ``SYN_PARAMS="-G NUM_TRACKERS=32"``. The results are given in the
following table, with the port budgets of ``syn/constraints.sdc``. No path
runs from an input port to an output port.

========================================  =============
Result                                    Reduced build
========================================  =============
Cells, receive buffer included            24,640
Flip-flops                                5,704
Worst slack, flip-flop to flip-flop       +1,398 ps
Worst slack, input port to flip-flop      +993 ps
Worst slack, flip-flop to output port     +777 ps
========================================  =============

5. Ordering and Flow Control
============================

th_hazard holds one address per tracker and per write-back entry (160
entries in the full build, 48 in the reduced build), with the state owner or
waiter, a next pointer, a tail flag and the way record. Owner here means the
entry that holds the line, not the SF owner of interface section 4.1. A
matching pass links behind the tail without touching the tags. When an owner
frees, its first waiter becomes owner at once, inherits the record and
replays. An ordered write gets DBIDRespOrd when it becomes owner and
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
1        Head decision and tracker           Same
         allocation in th_ingress
2        th_tracker's first slot             Same
3 to 6   P0 to P3, data command queued       P0 to P3, snoop handed to
         at P3                               th_snoop's priority slot
7        Data bank read issued from the      Snoop flit formed and registered
         queue
8        Data bank output, SECDED            Snoop flit valid
         correction
9        Line buffer rank merge (W0)
10       Line buffer macro write (W1),
         CompData pick registered
11       tx_dat grant, read presented
12       Line buffer macro read
13       Byte select, tx_dat payload stage
14       Flit valid
=======  ==================================  =================================

The targets (14 and 8 cycles) are those of interface section 9.1, so both
paths meet them with no cycle to spare, and any cycle added to either path
fails slc_hit_latency or dct_latency in ``make test``.

Throughput is one pass per cycle. Each pass needs at most one tag read and
one tag write in its bank, and the write buffers absorb the writes unless P3
commits to an SLC bank that already holds two rows while P0 reads it, or to
an SF bank that holds a row while P0 reads it. The data channels carry one line per cycle
each way. With 64 downstream entries and a mean subordinate latency of 90
cycles, traffic that reaches memory is held to about 0.71 lines per cycle by
Little's law, so the 0.85 target is met by SLC-served traffic. Requests use
only the ingress pool, and its 112 trackers held for about 110 cycles each
support about 1.02 transactions per cycle. One class can hold only its
reservation and the shared part, 64 trackers for each of classes 0 to 2 at
the floors, so traffic of one low class is held to about 0.58 transactions
per cycle. A
write-back entry lives about 20 cycles while a downstream entry is free,
because the subordinate's DBIDResp comes 2 to 6 cycles after the request
(interface section 9.2) and the entry is released when its data is sent, so
32 entries carry more than one dirty victim per cycle. When every downstream
entry is held by reads, a victim waits for one to free, and the pool then
drains at the rate of downstream frees.

The widest logic per stage is the hazard CAM at P1, which compares the
pass's line with 160 entries of 42 bits (48 in the reduced build) beside
their SF and SLC set fields, with a second line compare of every entry at the
P2 victim port. The other wide stages hold a 76-bit SECDED syndrome beside a
30-bit tag compare, a 128-way round-robin pick, a 64-bit add, or the line
buffer's one-hot AND-OR select of 128 bits of merge state from 128 lines
followed by a two-bit rank compare. The atomic ALU takes three stages, and
AtomicCompare at 32 bytes compares 16 bytes.

th_hazard was synthesized alone at the full size with ``syn/synth.sh`` and
the port budgets of ``syn/constraints.sdc``, giving 90,753 cells and 10,163
flip-flops. Every path into a flip-flop, the P1 compare and the P2 victim
compare included, meets 2.22 ns with at least +379.1 ps before placement.
The one failing path runs from an input port to an output port, from
``i_p3_wb_addr`` through the write-back address compare to
``o_p3_victim_waits`` (-68.0 ps), because the budgets leave such a path 20%
of the period. The reduced size was not synthesized alone.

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
DATA_BANKS           16         16
Receive buffers      8          8        Per channel
Transmit credits     15         15       Per channel
Atomic slots         16         16
Exclusive monitor    64         64       One entry per LPID
===================  =========  =======  =====================================

After reset the tag sweep clears every row, four banks in parallel, in the
time given in interface section 1.1. P0 launches nothing and no credits are
issued until it ends.

8. Unit Interfaces
==================

The unit port lists in ``rtl/`` are the interfaces. Their groups are given
in the following table.

==============  ==============================================================
Unit            Port groups
==============  ==============================================================
th_ingress      rx_req link, accepted request to P0 with its tracker index,
                tracker frees, internal allocation at P3, tx_rsp requests
                (RetryAck, PCrdGrant, error responder), dropped error data
th_sf, th_slc   P0 launch with bank blocks and write-buffer sets, P1 lock
                masks (and the partition group or SF record), P2 lookup and
                allocation results, P3 commit. th_slc adds the SF victim
                copy lookup, data commands, line buffer and write-back pool
                data
th_hazard       P0 pass, P1 lock masks and own SF record, P2 match, tail,
                own SLC record and SLC lock mask, P2 victim address, P3 insert, victim and write-back entry
                insert, releases and wake-ups
th_tracker      All of the above from the other side, plus snoop commands,
                downstream commands and events, line buffer control, atomic
                slots, CompAck and write data events, tx_rsp and tx_dat, and
                the request copy reads
th_trk_store    Request and SF victim writes, nine read ports (section 3.12)
th_snoop        Snoop command from P3, tx_snp link, gathered result per
                tracker
th_mem          Downstream commands, write-back pool, tx_req link,
                subordinate responses and data, events per tracker
th_dbuf         Clear, zero fill, two write ports, two read ports, full flags
                and the allocation notice for assertions
th_atomic       Slot allocation, operand data, execute, line buffer access
th_excl         P1 lookup, P2 pass or fail, P3 monitor update
th_regs         APB4, configuration, maintenance command, errors, counters
==============  ==============================================================
