# Tenorite-HN

Tenorite-HN is a coherent home-node slice for a 64-core server processor. A
slice is the point of coherence and serialization for one sixteenth of
physical memory. It holds a 2 MiB 16-way system-level cache (SLC), a
65,536-entry inclusive snoop filter (SF) over 32 clusters and 128 transaction
trackers, and moves one 64-byte line per cycle on its data channels. The
same RTL is instantiated 16 times and differs only by `SLICE_ID`.

```
 rx_req --> th_ingress --> main pipeline P0..P3 <-- replay set, wait lists
               |            | th_sf tags   th_slc tags   th_hazard   th_excl
               |            v
               |         th_tracker (entries, flow plans, step schedulers)
               |            |              |                  |
 tx_rsp <---- th_rsp_tx <---+        th_snoop --> tx_snp   th_mem --> tx_req
 rx_rsp ----> th_rsp_route           (fan-out, gather)     (64 downstream,
 rx_dat ----> th_dat_route --> th_dbuf line buffers         write-back pool)
                                 |  ^      ^--> th_slc data banks
                                 |  +--------- th_atomic
                                 +--> th_dat_tx --> tx_dat
 APB4 -----> th_regs --> o_irq
```

## Features

The following table lists what the RTL does today. Everything not listed
here is in the known-issues list below.

| Area | State |
|---|---|
| Channels | Seven credit-flow-controlled mesh ports (8-deep receive buffers, 15-credit transmitters), APB4 registers, error interrupt, inbound responses and data steered by TxnID, multicast snoops sent with any credit held and forwarding snoops first |
| Reset | `i_rst_n` registered at the port and again in one flop per unit (`th_reset_pipe`), handshake outputs and `o_irq` held low from the port, transmit credits returned in the two cycles before the units leave reset kept and passed on |
| Front end | Request checks, error responder for malformed and non-cluster requests with a 1,024-cycle write-data time-out, QoS reservations with hardware floors, RetryAck and PCrdGrant from a retry store that keeps every retry with its own stamp in one queue per class and grants the oldest aged retry of any class first, per-class and per-cluster overflow counts for retries beyond the store, the grant chosen a cycle ahead, a two-entry queue in front of P0 |
| Pipeline | P0 to P3 with the same-set interlock, bank write buffers with a shared spare row, locked-way masks, SF back-invalidation, dirty SLC victims through the write-back pool, write-back entries that take their line's way record from their first waiter, parking on internal trackers, write-back entries, SF ways and atomic slots, tag scrub and replay, set/way maintenance (clean, invalidate, clean and invalidate) as a pipeline pass that needs no tracker, holds new requests to its way's line while it waits, takes the next free write-back entry ahead of new SLC victims and clears BUSY only after the subordinate's Comp for its write-back |
| Flows | Shared, unique and once reads with DCT and its fallback, DMT and ReadNoSnpSep; WriteUnique and WriteNoSnp, full and partial, with DWT, ordered writes and WriteDataCancel; WriteNoSnpZero and WriteUniqueZero; WriteUniqueFullStash; WriteBackFull, WriteBackPtl, WriteCleanFull, WriteEvictFull and WriteEvictOrEvict; MakeUnique, Evict, StashOnceUnique and StashOnceShared; CleanUnique, CleanShared and CleanInvalid, with Comp sent once dirty data written down has left; MakeInvalid; CleanSharedPersist and CleanSharedPersistSep; every combined write-plus-CMO form with CompCMO, Persist or CompPersist as the specification fixes, a copy-back CleanSh form that lost its line snooping the other holders as CleanShared would; AtomicStore, AtomicLoad, AtomicSwap and AtomicCompare with the eight operations at every size, the old line built from snooped dirty data, the SLC or memory in either arrival order of snoop data and operand; snoopable exclusives decided on the SF and non-snoopable exclusives on the 64-LPID monitor |
| Storage | SF and SLC tags with SECDED and scrub, SLC data in 16 banks with SECDED over data and poison, PLRU and partition masks, allocation per request class (READ, READ_ONCE, WRITE, COPY_BACK, WRITE_EVICT, ATOMIC, STASH, CMO), line buffers in masked register-file macros with byte parity and a write-to-read bypass, the snoop command table in a register-file macro |
| Errors | Every error source of the register map logged with its line address on a lane of its own (SF and SLC tags, SLC data, write-back pool, subordinate responses including DMT reads by ReadReceipt and DWT writes, WriteDataCancel, malformed and non-cluster requests, line-buffer parity on both read ports), with counts, first-error record, overflow and interrupt; a subordinate RespErr passed in the requester's CompData or last response; after WriteDataCancel the requester's bytes have no effect and only dirty snoop data is written; way partitioning in four groups |
| Downstream | 64-entry table with registered picks and its entry rows and write-back pool (th_mem_pool) in register-file macros, subordinate responses and data registered on entry, DMT, DWT, ReadNoSnpSep with RespSepData held until the request has left on tx_req, CleanSharedPersistSep with the subordinate's CompCMO and Persist separate or combined |
| Tracker | Step schedulers and the replay candidate pick in one cycle and read the chosen entry in the next, step completion in th_trk_steps, and the request copies in th_trk_store beside th_tracker, in register-file macros in the full build (one copy per read port) |
| Data path | Cluster data on rx_dat registered in th_dat_route before the line buffers, the atomic unit and the tracker events |

The testbench checks every transaction's messages against the
specification's flow tables (`dv/top/th_tb_seq_check.sv`), beside the
reference model, the single-writer/multiple-reader assertion, the SF superset
check (at the end and at random cycles) and the final memory image.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, flit layouts, opcodes, every flow's message sequence, ordering, retry, targets |
| `doc/microarchitecture.rst` | Units, pipeline, storage formats, array layout for testbenches, budgets |
| `doc/registers.rst` and `sw/th_home_regs.h` | Register map and its C header |
| `doc/design_review.rst` | Review findings, fixes and the tests that cover them |
| `doc/protocol_model.rst` | The Murphi models of the protocol and the main pipeline |
| `doc/verification.rst` | Testbench, reference model, checkers and test list |

## Build and test

The tools are Verilator 5.052, slang and Yosys with `read_slang`, as
installed on the flow machines. The test command is `make ci`, which `.ci/run`
calls. `.ci/run` installs Debian's `ccache` where it is missing, and the
builds use it to share compiled objects.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full build (`th_home`) and the reduced build (`th_home_reduced`), waivers in `rtl/th_lint.vlt` and in the RTL with their reasons, and the check that every RTL file is as `verible-verilog-format` writes it (`make lint-format`) |
| `make test` | Every unit and top-level test in `dv/tests/cases/unit_tests.txt` and `top_tests.txt`, on fixed seeds, through `dv/run_tests.sh`. A line marked `xfail=<tag>` is a listed known issue and counts as an expected failure only when its run ends with that tag's shortfall and no other error |
| `make coverage` | The same tests built with line and branch points, then the points per unit against 90%; a unit below it fails unless `dv/coverage/known_misses.txt` lists it with its reason |
| `make elab` | Yosys reads both builds and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make mutants` | Every live row of `dv/mutants/mutants.tsv` (one-line faults applied to a copy of the RTL): each row against its test, the equivalent rows through their proofs, then the counts; fails on a surviving row or on more than two waived rows |
| `make formal` | SymbiYosys proofs of the FIFO, link, round-robin arbiter, ingress pool, LPID monitor and th_hazard, each with its property mirrored as SVA in a Verilator run |
| `make ci` | Lint, elaboration, `make coverage` (which runs the tests), formal and the mutant rows side by side (`make mutants-rows`), then the rows scored against the coverage stage's runs (`make mutants-score`) |
| `make acceptance` | 200,000 random requests with every request opcode drawn on the hot set (full build) and on the wide set (full and reduced builds), each set and build as four fixed-seed shards of 50,000 run side by side, with the counts summed per set and build (outside CI; `make acceptance-report` prints them again) |
| `make perf` | The performance workloads of the specification (`dv/tests/cases/perf_tests.txt`) and their report table, outside CI (`make perf-report` prints the table again) |
| `make mutants-prove` | The equivalence proofs of the mutant rows listed as equivalent, alone (`make mutants` runs them too) |
| `make mutants-check` | Lists the mutant rows whose old text has moved or is gone from the RTL, without building (`dv/mutants/run.sh --repoint` writes the new lines into the table) |
| `make model` | The Murphi models (outside CI, needs the Debian package `rumur`) |
| `make synth` | Both builds synthesized for ASAP7 with the platform's fake SRAM and register-file macros and a pre-placement timing estimate (outside CI, about 10 minutes for the reduced build and 30 for the full build on an 8-core machine) |
| `make pnr` | The stock OpenROAD flow in `$FLOW_HOME` on every unit of the reduced build (`th_home_reduced`), one after another, from `syn/config.mk` and `syn/constraints.sdc`, then the table of `syn/pnr_table.py`: cells, macros, area, setup slack and TNS at WC, hold slack at BC, router DRC count and unrouted nets, with every unit failing on negative setup or hold slack at either corner (outside CI). `make pnr UNIT=th_regs` lays out one unit |
| `make gate` | The reduced build synthesized as for `make synth`, then `dv/gate/tb_gate.sv` in Icarus Verilog on the netlist with the platform's ASAP7 cell models and the macro models of `dv/macros/`, from unknown state: it fails if any valid, credit, APB ready or error, or interrupt output is X or Z from the fourth reset cycle on, and it checks the ID, BUILD and CTRL registers and one ReadShared served from memory against the specification (outside CI) |

The reduced build is past what one layout of the stock flow can take on the
flow machines (its `make synth` size is in the measured results), so
`make pnr` lays out each of its sixteen units alone with the reduced-build
parameters. Every unit port gets
the block's port budget: 40% of the period as maximum delay, and 20 ps as
minimum input delay and -20 ps as minimum output delay. The delays are taken
from the clock at a register of the unit, as the neighbouring unit sits on
the same clock tree. A path between two units is therefore timed on each
side at unit level and as a whole only in the synthesized block. The per-unit folders are under `build/pnr/`.

Each unit takes its reset from a flop of its own in `th_reset_pipe`, behind
one register at the `i_rst_n` port (microarchitecture section 1.1). The
synthesis estimate times the reset port, that register and the copies, and
leaves out only the paths from each copy into the flops of its unit, whose
net has no buffer tree before placement. Those paths are timed by the unit's
layout from its `i_rst_n` port at the 40% budget. No layout places the
copies themselves beside their units, because the slice is not laid out as a
whole.

CI runs the top-level tests on short request counts. Each top-level test
starts from an initial block of its own, so that no generated function holds
every test. The slice testbench is compiled at -O1 (`TOP_OPT` in
`dv/run_tests.sh`), where its tests run about four times faster than at -O0
for about twice the compile time. The two slice builds start first, and the
unit tests build and run beside them. In `make ci` a mutant is built with the coverage stage's flags once that
stage has built the same variant, so only the C++ files that its fault
changes are compiled, and `make mutants` alone compiles its slice builds at
-O0. The mutation table holds deliberate
test bugs only, each applied to a copy of the RTL under `build/`. The
register-file simulation models in `dv/macros/` stand in for the platform's
Verilog, whose pin list does not match its LEF.

## Measured results

Each figure names the target that produced it and the RTL it was measured
on. "This RTL" is this release. "Previous RTL" is the release before it,
which differs from this one in th_tracker (a pass that links behind its line
hands its reserved tracker back) and th_slc (the set/way read way is
registered a cycle ahead). "Earlier RTL" is older than that, and the release
before the previous one differs from it in th_ingress, th_home and th_regs
(the class-3 reservation of one tracker per cluster). Timing and size come from ASAP7 synthesis with a pre-placement
estimate at the slow corner and no wire load. The synthesis figures of this
RTL include the reset paths from `i_rst_n`, the port register and the unit
copies, and leave out only the net from each copy into the flops of its own
unit, as described under Build and test. The performance figures were taken on this RTL by `make perf`, with the
subordinate model's write timing of known issue 12, and every workload passed
its checks.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Uncontended SLC read hit, request flit to CompData | at most 14 cycles | 14 cycles, this RTL (13 cycles before the register on the ingress head, earlier RTL) | `make test` (slc_hit_latency) |
| DCT forwarding snoop, request flit to snoop flit, alone and during a back-invalidation that snoops all 32 clusters, the read sent at every offset through the broadcast | at most 8 cycles | 8 cycles alone and at most 8 over 41 offsets, on both builds, this RTL | `make test` (dct_latency, full and reduced) |
| 50/50 read/write mix, SLC-resident hot set, lines at the requesters | at least 0.85 lines per cycle | 0.870 lines per cycle, this RTL (0.975 on earlier RTL) | `make perf` (perf_mix) |
| 50/50 read/write mix over twice the SLC, misses and dirty victims reaching the subordinates | at least 0.85 lines per cycle | 0.708 lines per cycle, no retry, 62.9 of 64 downstream entries busy, this RTL (missed, known issue 6) | `make perf` (perf_mix_spill) |
| Longest wait from first retry, classes 0, 1 and 2, hot set, wide set and single-line convoy | 1,500 cycles | 475, 249, 230 (hot); 554, 274, 221 (wide); 527, 442, 208 (convoy), this RTL. With the class-3 reservation of 32, classes 0 to 2 hold fewer trackers and are retried more often (known issue 15) | `make perf` (perf_retry_hot, perf_retry_wide, perf_retry_convoy) |
| Longest wait from first retry, class 3 | 200 cycles | 139 cycles over 461 class-3 retries with every cluster keeping two class-3 requests open, beyond the one of interface section 9.3 (classes 0 to 2: 170, 154, 150), this RTL. The hot set, wide set and convoy retried no class-3 request, and c3_idle_starts retried none over 24 starts from idle on each of three seeds (known issues 5 and 14) | `make perf` (perf_retry_top), `make test` (c3_idle_starts) |
| SLC hit under memory-bound load, longest, not retried | at most 160 cycles | 31 cycles over 24 hits (1,910 retried hits waited up to 695), this RTL | `make perf` (perf_mem_hit) |
| 50/50 mix over 2^24 lines | none (0.71 bound from 64 downstream entries) | 0.296 lines per cycle, one retry per accepted request, 31.9 of 64 downstream entries busy, 24.2 class-0 grants awaiting their re-send on average (44 at most), this RTL (known issue 6) | `make perf` (perf_mem_bound) |
| Copy-backs that evict dirty SLC lines | none | 0.269 data flits per cycle, this RTL (0.275 on earlier RTL) | `make perf` (perf_copy_back) |
| Set/way clean and invalidate of a line kept busy by six clusters | BUSY clear within 2,320 cycles (interface section 8) | 232 cycles (reduced) and 199 cycles (full) (maint_busy_line); with dirty victims from 24 clusters, 190 cycles (reduced) and 244 cycles (full), with 1,060 and 1,428 victim write-backs in the 2,000 cycles after the command against the one per two cycles the test requires (maint_busy_line_victims), this RTL | `make test` (maint_busy_line, maint_busy_line_victims) |
| Set/way clean of a dirty line whose write-back Comp is held 400 cycles | BUSY set until the Comp reaches rx_rsp, then clear within 8 cycles (interface section 8) | BUSY set at every poll before the Comp, and read clear 6 to 8 cycles after it, APB read included, on both builds, this RTL | `make test` (maint_busy_wb) |
| Set/way clean, then clean and invalidate, of an idle dirty line with every write-back entry taken | BUSY clear within 1,120 cycles (interface section 8, no cluster on the line) | 370 and 370 cycles (reduced, 16 entries) and 352 and 355 cycles (full, 32 entries) after the command, the first entry freed 110 and 108 (reduced) and 91 and 90 (full) cycles after it and taken by the command's write-back, this RTL | `make test` (maint_pool_full) |
| Random requests from 32 clusters, hot set (full build) and wide set (full and reduced builds), every read checked | 200,000 per set, every opcode | pass on this RTL in all 12 shards: 200,027 requests on the hot set (full), 202,231 on the wide set (full) and 202,227 on the wide set (reduced), four shards of about 50,000 each, 232,484 reads checked and 1,069,076 transactions sequence-checked, SF superset and final image clean in every shard. Every request opcode of interface table 2.2 was sent on each set and build. Exclusive pairs passed 725 to 824 times per wide-set shard and never on the hot set (known issue 11) | `make acceptance` |
| Worst slack at 2.22 ns, reduced build | 0 ps (aim 200 ps before placement) | +230.1 ps, TNS 0, from `i_psel` through th_regs to `o_prdata`, port to port within the two port budgets. The worst path inside a unit is th_atomic's ALU into its result FIFO with +294.8 ps. The worst reset path runs from `i_rst_n` through the output gate to `o_irq` with +279.3 ps. This RTL | `make synth` (reduced build) |
| Worst slack at 2.22 ns, units of the data path alone, reduced size, with the SDC's port budgets | 0 ps (aim 200 ps) | th_dat_route +777.4 ps from a register to an output, th_mem +226 ps, th_dbuf +386.4 ps, earlier RTL | `syn/synth.sh` per unit |
| Worst slack at 2.22 ns, units of the pipeline alone at the full size, with the SDC's port budgets | 0 ps (aim 200 ps) | th_sf +39.1 ps from `i_p0_addr` into a tag macro address; th_slc +113.5 ps; th_hazard +344.4 ps; th_ingress +78.3 ps from `i_rsp_ready` into the pool's counts (+160.5 ps at the reduced size), th_ingress on previous RTL and unchanged since, the others on earlier RTL (known issue 1) | `syn/synth.sh` per unit |
| Worst slack at 2.22 ns, tracker units alone, with the SDC's port budgets | 0 ps (aim 200 ps) | th_tracker +122.7 ps at the reduced size (44,816 cells) from the SF presence of the P2 pass into a flop, earlier RTL, and +60.8 ps at the full size (154,763 cells) from the line buffer's full flag into the downstream command, earlier RTL (known issue 2); th_trk_store +892.3 ps reduced and +351.9 ps full (17 register-file macros), earlier RTL | `syn/synth.sh` per unit |
| Worst slack at 2.22 ns, full build | 0 ps | +191.4 ps, TNS 0, on the same APB path as the reduced build. Inside the units the worst are th_ingress with +218.8 ps from a tracker's step register into the pool's counts, th_dbuf with +247.4 ps and th_sf with +277.8 ps from a tag bank into a flop. The worst reset path is the same as in the reduced build (+279.3 ps from `i_rst_n` to `o_irq`), this RTL | `make synth` |
| Reduced build size | 50,000 cells per unit | 439,864 cells, 70,864 flops, 155 macros. Every unit is under the limit, the largest being th_slc (47,834 cells), th_tracker (46,371) and th_trk_store (42,190), this RTL | `make synth` (reduced build) |
| Full build size | | 744,527 cells, 112,186 flops, 422 macros. The largest units are th_tracker (159,276 cells), th_dbuf (112,807), th_hazard (90,500) and th_snoop (86,946), this RTL | `make synth` |
| Layout, reduced build, unit by unit | every net routed, no DRC, no negative slack at WC and BC | Clean on previous RTL and unchanged since: th_ingress (38,817 cells, 2 macros): setup +140.8 ps, hold +7.9 ps; th_regs (8,786 cells): +129.6 ps, +25.4 ps; th_dat_route (30,951 cells): +338.4 ps, +37.2 ps; th_atomic (40,063 cells): +170.8 ps, +23.4 ps; th_trk_store (42,769 cells): +379.2 ps, +41.5 ps. Clean on earlier RTL and unchanged since: th_rsp_route (2,482 cells): +532.0 ps, +41.1 ps; th_snoop (34,972 cells): +403.9 ps, +28.9 ps; th_mem (34,735 cells, 17 macros): +120.4 ps, +1.1 ps; th_rsp_tx (483 cells): +152.4 ps, +31.2 ps; th_dat_tx (6,597 cells, die sized for its ports): +108.9 ps, +11.2 ps; th_hazard (30,277 cells): +146.8 ps, +8.4 ps; th_excl (17,489 cells): +85.9 ps, +15.1 ps. Each has TNS 0, 0 DRC and 0 unrouted nets. th_tracker (43,966 cells) was clean on earlier RTL (+204.3 ps, +6.0 ps) and has changed in this release. th_sf, th_dbuf and th_slc have never been laid out clean; their best figures are WC setup +2.7 ps after clock tree synthesis with global routing congested (th_sf), -28.4 ps after clock tree synthesis (th_dbuf) and -16.9 ps after clock tree synthesis with 161 congested cells left when global routing was stopped (th_slc) (known issue 3) | `make pnr UNIT=...` |
| Synthesized reduced netlist from X in Icarus | every control output known after reset, one transaction correct | pass after 208 cycles: ID, BUILD and CTRL registers and one ReadShared served from memory, on the netlist of this RTL's reduced build | `make gate` |
| `make formal` | every proof and mirror passes | 8 of 8 rows pass in `.ci/run` on this RTL, every proof unbounded (the ingress pool by k-induction at k = 2, the rest by PDR), th_hazard at two trackers with the maintenance input driven and its cover reached at depth 13 | `make formal` |
| Line and branch coverage per unit | 90% | met by every unit: lowest th_mem at 97.3% of lines and th_home at 97.7% of branches, th_tracker at 100% of lines and 99.7% of branches, in `.ci/run` on a clean clone of this RTL (423 runs: 422 passing and c3_grant_run an expected failure with its listed shortfall, known issue 5) | `make coverage` in `make ci` |
| Mutants | every row killed or proved equivalent, at most two waived | 32 live rows on this RTL: 26 killed, 5 proved equivalent (m03, m12, m18, m22, m28), 1 waived (m04), none surviving, scored in `.ci/run` against the unmutated runs of the coverage stage. m03 and m18 are proved on th_tracker and th_hazard joined as th_home joins them. m38 and m39 restore the faults of m07 and m36, which were dropped unrun, and m37 is killed by mt_wb_park from a zero initial state. No row has been drawn in th_reset_pipe | `make ci` (`make mutants` alone runs its own baselines) |
| `.ci/run` on a clean clone, 8-core machine | half an hour | 35 min 56 s with an empty HOME on this RTL, beside global routing of a unit layout and a synthesis of the full build, with the compiler cache partly filled by earlier builds: lint, elaboration, 423 test runs with coverage, formal and 32 mutant rows (28 min 10 s on previous RTL with the machine otherwise idle) | `.ci/run` |
| `.ci/run` on a 2-core machine | 120 minutes | not measured (known issue 10) | `.ci/run` |
| Murphi models | no error, each under 300 s | not met: th_pipeline_four_lines fails with a deadlock that the specification allows (known issue 7). Whole script once, one model at a time under `nice -n 5` at load 16.35 to 21.49, 397 s in all: th_protocol 92,350 states in 2 s, th_protocol_clean 78,454 in 1 s, th_protocol_write 599,876 in 11 s, th_protocol_all (ReadUnique, CleanUnique and WriteUniqueFull together) 1,292,959 in 24 s, th_protocol_retry 474,327 in 5 s, th_protocol_retry_clean 589,941 in 6 s, th_protocol_retry_write 453,496 in 4 s, th_protocol_retry_all 1,627,418 in 20 s, th_pipeline 286,898 in 5 s, th_pipeline_one_set 676,268 in 13 s and th_pipeline_four_trackers 2,308,726 in 58 s, no error and every cover reached; th_pipeline_four_lines deadlock after 3,284,205 states in 64 s | `dv/murphi/run_models.sh build/model`, as `make model` runs it |

## Known issues

Each line gives the issue and its reason. Each failing test is listed as
xfail in `dv/tests/cases/top_tests.txt` with its reason.

1. On this RTL the reduced build meets 2,220 ps before placement by 230.1 ps and the full build by 191.4 ps, both on the APB read from `i_psel` to `o_prdata`, so the full build is short of the 200 ps aim. The margin of this path moves by up to 60 ps between syntheses of nearly the same RTL (172.0 and 179.7 ps on earlier RTL). Synthesized alone with the SDC's port budgets, th_sf at the full size has +39.1 ps from `i_p0_addr` into the tag macro address on earlier RTL, because one gate drives the address pins of 20 macros with no buffer tree in the estimate, and th_ingress has +78.3 ps at the full size and +160.5 ps at the reduced size from `i_rsp_ready` through the grant into the pool's counts, previous RTL, with th_ingress unchanged since.
2. th_tracker meets the clock alone with +122.7 ps at the reduced size on earlier RTL, short of the 200 ps aim. Its first layout missed by 13.1 ps after global routing on the input-to-output path from `i_dbuf_full` to `o_mem_cmd`, so the full flags now reach the opcode from a flop copy. The full size had +60.8 ps on that path before the change and has not been synthesized alone since. With the internal tracker taken at P3 from a flop, a pass right behind a taking pass parks on trackers. perf_mix reaches 0.870 lines per cycle on this RTL against 0.975 on earlier RTL, with the ingress stage held by a pass to the same set in 12.8% of cycles (0.5% on earlier RTL), and no run separates the effect of this change. The register on the ingress head adds a cycle, so the uncontended SLC hit and the DCT snoop take 14 and 8 cycles, exactly their limits.
3. `make pnr` has laid out twelve of the sixteen units clean at both corners on RTL that has not changed since (table above). th_tracker was laid out clean on earlier RTL (+204.3 ps setup, +6.0 ps hold) and is changed in this release in th_trk_table, where a pass that links behind its line now hands its reserved tracker back (a few gates on the reservation and free paths), and it has not been laid out again. th_sf, th_dbuf and th_slc have not been laid out clean, and each has had at least two attempts. th_sf: the first layout (50,947 cells after synthesis) failed in clock tree synthesis, because the macro placer had set the 20 tag macros side by side along the die edges with their clock pins in the blocked gaps between them, and hold repair stopped at its buffer limit after 13,283 buffers with -411.6 ps left at the macro write-data pins. The second, with the macros in columns whose pin edges face channels of standard cells (`syn/macro_place.tcl`), ended clock tree synthesis with no violation (3,090 hold buffers, WC setup +2.7 ps, the best figure), but global routing still had 10,099 congested cells (16,787 tracks over capacity) after 10 of its 30 extra iterations, nearly all in the two cell channels between the macro columns, and was stopped. A third, on previous RTL with th_sf unchanged since, set its die by hand to 30% utilization and an aspect ratio of 2 (the 20 macros in three columns with 108.6 um channels, a setting not kept in `syn/config.mk`). Global routing converged with no overflow, but with its wires the WC setup slack fell from -6.6 ps after clock tree synthesis to -512.9 ps on 255 endpoints after repair, on paths from the tag macros through the ECC check into `o_p2_err_single`, and it was stopped before detailed routing. th_dbuf: the first layout failed hold repair at its buffer limit (9,407 buffers, -190.8 ps at the write-data pins of its 56 register-file macros). The second, with the same columns, repaired hold with 886 buffers and ended clock tree synthesis at WC setup -28.4 ps on 35 endpoints (the `o_full` flags, the byte codes and `w1_valid_r`, reached from the write ports through the line select), the best figure, and was stopped in global routing. A third at 25% utilization, with th_dbuf as in this RTL, ended clock tree synthesis at -38.0 ps on 39 endpoints, and global routing, told by hand to go on past congestion, ended its 30 extra iterations with 12 overflowed tracks; it was stopped in the repair after global routing. A form of th_dbuf that builds each line's full flag and codes from its own state and the broadcast byte enables met setup after clock tree synthesis (+23.2 ps at 40% utilization, -17.9 ps at 25%), but its global routing kept about 10,000 congested cells through ten extra iterations at both, so it was not kept. th_slc: the first attempt, on previous RTL, placed the 60 macros in seven columns at 28% utilization with routability-driven placement, which took 2 h 20 min. It ended clock tree synthesis at WC setup -139.6 ps on 36 endpoints, on the port-to-port path from `i_p2_read_way` to `o_p2_read_addr`, which this RTL now starts from a flop, and its global routing had more than 10,000 congested cells (14,656 tracks over capacity) after five extra iterations, all in the middle of the die where the read data of the 16 banks met. It was stopped. The second, on this RTL with the settings now in `syn/config.mk` (macros stacked by bit slice, no routability passes), ended clock tree synthesis at WC setup -16.9 ps on one endpoint (`err_valid_r`), the best figure, and its global routing was down to 161 congested cells (203 tracks over capacity) after 15 of its 30 extra iterations. It was stopped at the eighteenth, to give the machine's memory to the CI run, so th_slc has had no detailed routing. The reset copies of `th_reset_pipe` are placed by no layout. Detailed routing took 11 to 16.8 GB per unit (16.8 GB for th_trk_store) and global routing of th_slc 7.4 GB, so only one unit can route at a time on a 24 GB machine, and the first routing of th_trk_store on previous RTL was killed by the kernel when the machine ran out of memory; the second, started again from global routing with other jobs held back, is the clean result above.
4. A set/way command that finds its way locked holds new requests to that line at the head of the request receive buffer until it commits, and every request behind them waits too, whatever its line, re-sent retries included (design review finding R35, no fix in this release). The hold ends within 200 (C + 4) cycles of the write that starts the command, for C clusters with a request open to the line, which is 2,000 cycles at C = 6 and 7,200 at C = 32 (microarchitecture section 2.6). While it lasts, an SLC read hit that is not retried can exceed the 160-cycle bound of interface section 9.1, and a retried request the 200-cycle class-3 and 1,500-cycle bounds of sections 7.3 and 9.1, each by at most the length of the hold. The 14-cycle hit and 8-cycle DCT targets are measured on an idle slice and are not affected. maint_hold_other_line measures an SLC hit to another line queued behind a held request (170 cycles from its request on the reduced build and 145 on the full build), and maint_hold_pool_full has a command find its way locked and the pool full at once (BUSY clear 376 cycles after the write, bound 1,520).
5. The retry bounds of interface section 7.3 cannot be shown for the worst case. Counting the waiting retries that classes 0 to 2 leave outside the 80 trackers they can hold, the hold of a granted tracker before its re-send and the PCrdGrant's own trip (review findings Q3 to Q5), the any-class arithmetic gives up to 1,647 cycles with grants in consecutive cycles and 1,822 cycles when every grant waits a cycle, over the 1,500-cycle target (review finding P2). A retried class-3 request stays under 200 cycles only while its re-send meets a run of at most 12 grants (review finding C3). c3_grant_run (full build, listed `xfail=grant_run_not_built`, which fails the line on any other check) keeps every cluster's eight requests open, two of them of class 3, so that 64 class-3 requests compete for the 32 reserved trackers, and counts the grants each re-send meets before it leaves the receive buffer. On this RTL every class met its bound (longest waits 159, 136, 132 and 110 cycles over 263, 211, 140 and 170 re-sends), and the longest run it built was 14 grants, but a class-3 re-send met at most 9, so no class-3 re-send behind a run of more than 12 has been shown. The measured waits of every workload are in the table above.
6. The memory-bound mix (perf_mem_bound) stays far below its 0.71 bound at 0.296 lines per cycle on this RTL, because every new request is retried once (0.296 RetryAck per cycle against 0.296 lines per cycle). New requests pass waiting retries only while more than four trackers are free for their class (review finding R30). The testbench counts at the slice ports the PCrdGrants whose re-sent request has not reached rx_req. Class 0, the only class of the mix, may hold 64 trackers. On average 24.2 of them (44 at most) were held for such grants beside 35.4 busy trackers, so the class stayed near its four-tracker margin. A re-send reached rx_req 81.9 cycles after its grant on average, 77.8 of them in the request mesh, while 23.6 new requests reached rx_req ahead of it, and a request waited for an rx_req credit in every cycle of the window. perf_mem_hit shows the same pattern (31.4 class-0 grants awaiting re-send, 100.6 cycles from grant to re-send), so its retried hits waited up to 695 cycles. The spill mix (perf_mix_spill) misses its 0.85 target at 0.708 lines per cycle on this RTL, with no retry, limited by the 64-entry downstream table (62.9 entries busy on average and the downstream command held in 38.6% of cycles).
7. The message model meets ReadUnique, CleanUnique and WriteUniqueFull on one line two at a time, because its two clusters hold at most two requests, and three at once would need a third cluster (`doc/protocol_model.rst` section 4). Its slowest configurations took 103 s (th_protocol_all, alone) and 134 s (th_pipeline_four_lines, beside other models), and th_protocol_all took 148 s beside another verifier at load 33 to 40, a margin of about two under the 300-second limit of `make model` on a busy machine. No test has built review finding C9 on the RTL, because no sequence at the ports has been found that frees every busy tracker between the P2 and P3 of a pass that parks on trackers. The RTL re-checks at P3 for that case, as the pipeline model does.
8. A cancel started by a subordinate is not tested, because the specification gives a subordinate no message to start one. The cancel that a subordinate reports in its Comp is tested (flow_wns_dwt_cancel_full and flow_wns_dwt_cancel_ptl).
9. th_trk_table and th_tracker each hold a little over 600 lines of logic, the size at which a module is split.
10. `.ci/run` took 35 min 56 s on this RTL on 8 cores with an empty HOME and a partly filled compiler cache, over the half-hour aim, while a unit's global routing and a synthesis of the full build ran beside it and the memory brake of the machine paused some of its builds. It took 28 min 10 s on previous RTL on an otherwise idle machine and 28 min 30 s on earlier RTL from an empty cache. It has never been run on a 2-core machine.
11. A few rules of interface section 4.11 have no test. A passing exclusive store answered DERR or NDERR cannot be made at the ports, because a WriteNoSnp without DWT is answered with CompDBIDResp at its pass, before the subordinate answers. A ReadNoSnp with Excl answered NDERR is not run, because the sequence checker accepts NDERR only from the error responder, although section 3.2 passes a subordinate's NDERR on. Poisoned write data (excl_monitor_poison), immediate writes with no byte enabled (excl_monitor_no_bytes), retried exclusive stores, writes and loads (excl_monitor_retry) and two exclusive loads of one LPID to different lines in flight (excl_monitor_two_lines) are tested. The last shows only that exactly one of the two lines is held, because section 4.11 leaves the order free. The cluster model keeps one non-snoopable exclusive per LPID open at a time, and excl_monitor_two_lines sends its pair as raw requests. In the random tests each exclusive load is followed by its exclusive store. On the hot set of the acceptance runs no exclusive store passed (0 of about 1,650 per shard), because each of its few lines has about 32 requests queued and a clearing write or invalidation of another cluster always comes between a load and its store. Passing exclusives at the acceptance's size are therefore shown on the wide set only.
12. Every finding of `doc/design_review.rst` has a test or run except R40 and C6, which changed only wording, and C9 of section 6, which the pipeline model found and no RTL test has built (known issue 7). C8 is built by pipe_reserved_owner, which stopped the RTL before its fix. C3's directed test, c3_grant_run, has not built the case it aims at (known issue 5). Under `+SUB_WRITE_LATENCY` the subordinate model keeps its DBIDResp, Comp and ReadReceipt windows at its own ports, and the `make perf` figures, whose workloads use that switch, were taken with that timing on this RTL. By a reading of its code, not by a run, its read data still leaves one cycle later at its own ports than the latency it draws. Of the review of section 8, P1 (retry bounds with every internal tracker busy) has no fix in this release, P2 is not closed (known issue 5), and P12 has no test. Of the review of section 9, Q2 changed th_ingress and is checked by the model of tb_th_ingress in its random phases, Q1 and Q6 are stated in interface section 7.3 with no change to the design, Q6 is built by the th_ingress unit test ingress_pass_grant at both sizes, and the WriteUniqueFull case of Q1 by c3_behind_own_write (its ReadShared case is not built), and Q3 to Q5 and Q7 to Q10 changed only the documents (Q7's cost is known issue 15). P5 is covered by p5_overflow_no_head and P7 by cb_cmo_lost_bytes.
13. Mutant m04 is waived: the fault moves only the cycle of the atomic result write, and the specification gives no atomic latency that a test could check.
14. Under the workloads of interface section 9.3, with at most one class-3 request per cluster, a class-3 request is retried only in the three cases that section 7.3 lists (a waiting class about to take one of the last free trackers, free trackers all held by internal flows, and the class-3 reservation full while a cluster's previous class-3 tracker finishes or a freed class-3 tracker serves a back-invalidation). For such a retry the 200-cycle bound cannot be shown while rx_req is the bottleneck, because its re-send waits in the request mesh behind every flit sent before it. c3_idle_starts (full build, `make test`) starts the retry mix over 50,000 lines from idle 24 times and checks every class-3 wait against 200 cycles. On seeds 720 to 722 it sent 1,540 to 1,598 class-3 requests on this RTL and retried none, while classes 0 to 2 waited up to 660 cycles. On earlier RTL, whose class-3 reservation was 16, seed 721 retried five class-3 requests at the start of one mix and they waited up to 306 cycles, and five of eight further seeds missed with 278 to 299 cycles. c3_behind_own_write (full build) builds the third case at the floors: cluster 5's next class-3 request is retried while the tracker of its WriteUniqueFull still waits for the subordinate, and with no flit ahead of its re-send it is accepted 35 cycles after its RetryAck. The other two cases have not been built on purpose by a test.
15. The class-3 reservation of one tracker per cluster leaves classes 0 to 2 at most 80 of the 112 pool trackers (96 with the earlier class-3 floor of 16), and one of them at most 64 at the floors. Under the retry workloads, where granted trackers wait about 140 cycles for their re-sends, this costs throughput that no target covers. On this RTL perf_retry_wide carries 0.362 lines per cycle at the requesters with 6,563 RetryAcks, against 0.690 and 2,115 on earlier RTL, and perf_retry_hot 0.505 with 4,474 RetryAcks against 0.724 and 1,689. Their longest class-0 waits grew from 170 to 554 and from 155 to 475 cycles, inside the 1,500-cycle target. perf_mix, perf_mix_spill, perf_mem_bound, perf_mem_hit and perf_copy_back carry the same lines per cycle as before, within 0.003. Programming QOS_RESERVE cannot return the trackers, because a reservation is never below its floor.
