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
| Channels | Seven credit-flow-controlled mesh ports (8-deep receive buffers, 15-credit transmitters), APB4 registers, error interrupt |
| Front end | Request checks, error responder for malformed and non-cluster requests with a 1,024-cycle write-data time-out, QoS reservations with hardware floors, RetryAck and oldest-first PCrdGrant with an age limit, the grant chosen a cycle ahead, a two-entry queue in front of P0 |
| Pipeline | P0 to P3 with the same-set interlock, bank write buffers, locked-way masks, SF back-invalidation, dirty SLC victims through the write-back pool, write-back entries that take their line's way record from their first waiter, parking on internal trackers, write-back entries, SF ways and atomic slots, tag scrub and replay |
| Flows | Shared, unique and once reads with DCT and its fallback, DMT and ReadNoSnpSep; WriteUnique and WriteNoSnp, full and partial, with DWT, ordered writes and WriteDataCancel; WriteNoSnpZero and WriteUniqueZero; WriteUniqueFullStash; WriteBackFull, WriteBackPtl, WriteCleanFull, WriteEvictFull and WriteEvictOrEvict; MakeUnique, Evict, StashOnceUnique and StashOnceShared; CleanUnique, CleanShared and CleanInvalid, with Comp sent once dirty data written down has left; MakeInvalid; AtomicStore, AtomicLoad, AtomicSwap and AtomicCompare with the eight operations at every size, the old line built from snooped dirty data, the SLC or memory in either arrival order of snoop data and operand; snoopable exclusives decided on the SF and non-snoopable exclusives on the 64-LPID monitor |
| Storage | SF and SLC tags with SECDED and scrub, SLC data with SECDED over data and poison, PLRU and partition masks, line buffers in masked register-file macros with byte parity and a write-to-read bypass, the snoop command table in a register-file macro |
| Errors | Every error source of the register map logged with its line address on a lane of its own (SF and SLC tags, SLC data, write-back pool, subordinate responses including DMT reads by ReadReceipt and DWT writes, WriteDataCancel, malformed and non-cluster requests, line-buffer parity on both read ports), with counts, first-error record, overflow and interrupt; way partitioning in four groups |
| Downstream | 64-entry table, DMT, DWT, ReadNoSnpSep, write-back pool, and the subordinate side of persist CMOs and combined write-plus-CMO (the tracker does not issue them yet) |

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
| `make lint` | Verilator `-Wall` and slang on the full build (`th_home`) and the reduced build (`th_home_reduced`), waivers in `rtl/th_lint.vlt` and in the RTL with their reasons |
| `make test` | Every unit and top-level test in `dv/tests/cases/unit_tests.txt` and `top_tests.txt`, on fixed seeds, through `dv/run_tests.sh` |
| `make elab` | Yosys reads both builds and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make mutants` | The mutants of `dv/mutants/ci_set.txt` (one-line faults applied to a copy of the RTL) against their tests |
| `make ci` | The four targets above, lint, elaboration and tests side by side |
| `make mutants-all` | Every row of `dv/mutants/mutants.tsv` (outside CI) |
| `make acceptance` | 100,000 random requests on the hot set (full build) and on the wide set (reduced build), outside CI |
| `make perf` | The performance workloads of the specification (`dv/tests/cases/perf_tests.txt`) and their report table, outside CI (`make perf-report` prints the table again) |
| `make coverage` | Line and branch points per unit from the unit and top-level tests against 90%, outside CI (`COV_UNITS` and `COV_TOP` pick the tests) |
| `make formal` | SymbiYosys proofs of the FIFO, link, arbiters, ingress pool and LPID monitor, each with its property mirrored as SVA in a Verilator run, outside CI |
| `make model` | The Murphi models (outside CI, needs the Debian package `rumur`) |
| `make synth` | Both builds synthesized for ASAP7 with the platform's fake SRAM and register-file macros and a pre-placement timing estimate (outside CI, about 80 minutes) |

CI runs the top-level tests on short request counts. The slice testbench is
compiled without C++ optimization, because the inlined test selection is one
very large function. The mutation table holds deliberate test bugs only, each
applied to a copy of the RTL under `build/`. The register-file simulation
models in `dv/macros/` stand in for the platform's Verilog, whose pin list
does not match its LEF.

## Measured results

Each figure names the target that produced it. Timing and size come from
ASAP7 synthesis with a pre-placement estimate at the slow corner and no wire
load. Figures marked "before" were measured on the RTL before the line
buffers moved into macros and the tracker gained the atomic, exclusive, zero
and stash flows, and have not been measured again.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Uncontended SLC read hit, request flit to CompData | at most 14 cycles | 11 cycles | `make test` (slc_hit_latency) |
| DCT forwarding snoop, request flit to snoop flit, alone and during a 31-target invalidation | at most 8 cycles | 7 cycles | `make test` (dct_latency) |
| 50/50 read/write mix, SLC-resident hot set | at least 0.85 lines per cycle | 0.703 (before), a miss | `make perf` workload `perf_mix`, run once by hand with its arguments |
| Longest wait from first retry, wide set, classes 0 to 2 and class 3 | 1,500 and 200 cycles | 132 and 0 (no class-3 retry occurred) (before) | `make perf` workload `perf_retry_wide`, run once by hand |
| SLC hit under memory-bound load, longest, not retried | at most 160 cycles | 35 cycles, mean 14.3 over 6,346 hits (before) | `make perf` workload `perf_mem_hit`, run once by hand |
| Copy-backs that evict dirty SLC lines | none | 0.286 lines per cycle (before) | `make perf` workload `perf_copy_back`, run once by hand |
| Random requests from 32 clusters, hot set and wide set, every read checked | 200,000 | 100,004 and 100,553 requests passed (before), both on the reduced build | `make acceptance` |
| th_dbuf alone, reduced build | 50,000 cells | 64,445 cells, 6,980 flops, 56 register-file macros, +334 ps before placement | `syn/synth.sh th_dbuf` with `SYN_PARAMS="-G NUM_TRACKERS=32"` |
| Worst slack at 2.22 ns, reduced build | 0 ps | -665 ps (before) | `make synth` |
| Worst slack at 2.22 ns, full build | 0 ps | -2,418 ps (before) | `make synth` |
| Reduced build size | | 627,860 cells, 92,720 flops, 83 macros (before, th_dbuf then 208,542 cells) | `make synth` |
| `.ci/run` on a clean clone, 8-core machine, compiler cache warm from earlier builds | ten-minute aim | 7 min 45 s (11 min 39 s with a colder cache) | `.ci/run` |
| Murphi pipeline models with the write-back way record from the first waiter | no error, each under 300 s | no error, 9,739,840 states in 1,396 s and 5,585,711 in 584 s, on a machine at load 25 to 33 | `make model` (run past its limit by hand) |

## Known issues

Each line gives the issue and its reason.

1. The combined write-plus-CMO forms, CleanSharedPersist and CleanSharedPersistSep are answered with NDERR and change nothing, because their tracker plans are not built. th_mem already sends their downstream sequences.
2. The READ, READ_ONCE, WRITE, STASH and CMO allocation classes are ignored, so only copy-backs and atomics allocate in the SLC, because allocating reads and writes are not built yet.
3. Set/way maintenance is not built in the tracker, so a command never runs (test reset_maint fails and is listed).
4. Atomics and snoopable exclusives run through the tracker but are not yet correct: AtomicStore is answered with CompData instead of Comp, an atomic can send CompData twice (at_ops, at_compare32 and at_slots fail), and the snoopable exclusive tests ex_race and ex_inval fail. The random tests that draw atomics, zero writes and stash writes (random_hot 215, random_wide 216) read data that matches no version of its line, which is data corruption. Each failing test is listed as xfail in `dv/tests/cases/top_tests.txt` with its reason.
5. Timing has not been measured since the line buffers moved into macros and th_regs registered its inputs. The last `make synth` missed 450 MHz by 665 ps (reduced) and 2,418 ps (full), with the worst paths starting at the tracker's arbiters and crossing units in one cycle. The ingress grant choice is not yet split across cycles, the P0 launch choice still reaches the ingress pool update in one cycle, and the two-level 128-entry round-robin arbiter is slower than the flat one from input to output in a pre-placement estimate (-935 ps against -757 ps with 40% port budgets).
6. th_dbuf is 64,445 cells in the reduced build against the 50,000-cell limit per unit, mostly in the rank-code update, and the other units have not been measured since, so `make pnr` has not been run.
7. Two arrays over 4,096 bits stay in flops (th_dat_route's receive buffer in both builds, th_snoop's command table in the full build), which ORFS synthesis refuses.
8. The 50/50 mix reached 0.703 lines per cycle against 0.85, the hot-set and single-line-convoy retry waits are not measured, and the class-3 retry bound of 200 cycles cannot be shown for a single-line convoy with aged retries (interface specification section 7.3).
9. Line-buffer parity errors poison the data but are not logged, because the error log has no line-buffer source yet.
10. An SLC data error on a read issued by a tracker's scheduler (the DCT fallback read) logs line 0, because the tracker does not yet drive th_slc's scheduler address.
11. th_mem drops an error report when more than two of one kind wait at once.
12. The unit test of th_snoop at 128 trackers misses one coverage floor (a response and a data flit for one tracker in one cycle) and is listed as failing.
13. Coverage and formal targets are not built yet.
14. The mutants of th_tracker, th_mem, th_ingress and th_home are drawn but not yet run, so they are not in CI.
15. `make model` does not finish within its 300-second limit per model on a loaded machine, and th_protocol was not rerun with the current rules.
16. On a copy-back from an SF owner, th_excl marks other LPIDs' monitor entries at the pass and clears them from the data state; this has no directed top-level test.
17. The memory-bound 50/50 figure counts lines at the slice ports only, which DMT and DWT data bypass.
18. With dirty data written down, the slice's Comp for CleanShared, CleanInvalid and CleanUnique reaches R one cycle before the data flit reaches S, which the sequence checker rejects (flow_clean_shared, flow_clean_invalid and flow_clean_unique are listed as failing). random_hot 16 and random_wide 17 report those flows and copy-backs without failing, because random_wide 17 also files two downstream reads under one WriteBackPtl, which is not yet analysed, and random_wide 17 draws no WriteNoSnp or WriteUniquePtl.
19. err_write_reuse and r15_bi_wb_inflight fail on the sequence checker, the first because its atomic write data has byte enables outside the operand window and the second because two SLC write-backs of one line are filed under one transaction.
20. Mutant m26 (the in-flight pass count into th_slc_data) survives tb_th_slc since th_slc_data stopped holding reads behind writes to other sets, because no seed of the test now fills the data queue. It is out of the CI set until a test holds that queue full.
