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
| Front end | Request checks, error responder for malformed and non-cluster requests with a 1,024-cycle write-data time-out, QoS reservations with hardware floors, RetryAck and PCrdGrant from one FIFO per class with the oldest aged head of any class first, the grant chosen a cycle ahead, a two-entry queue in front of P0 |
| Pipeline | P0 to P3 with the same-set interlock, bank write buffers with a shared spare row, locked-way masks, SF back-invalidation, dirty SLC victims through the write-back pool, write-back entries that take their line's way record from their first waiter, parking on internal trackers, write-back entries, SF ways and atomic slots, tag scrub and replay, set/way maintenance (clean, invalidate, clean and invalidate) as a pipeline pass that needs no tracker |
| Flows | Shared, unique and once reads with DCT and its fallback, DMT and ReadNoSnpSep; WriteUnique and WriteNoSnp, full and partial, with DWT, ordered writes and WriteDataCancel; WriteNoSnpZero and WriteUniqueZero; WriteUniqueFullStash; WriteBackFull, WriteBackPtl, WriteCleanFull, WriteEvictFull and WriteEvictOrEvict; MakeUnique, Evict, StashOnceUnique and StashOnceShared; CleanUnique, CleanShared and CleanInvalid, with Comp sent once dirty data written down has left; MakeInvalid; CleanSharedPersist and CleanSharedPersistSep; every combined write-plus-CMO form with CompCMO, Persist or CompPersist as the specification fixes; AtomicStore, AtomicLoad, AtomicSwap and AtomicCompare with the eight operations at every size, the old line built from snooped dirty data, the SLC or memory in either arrival order of snoop data and operand; snoopable exclusives decided on the SF and non-snoopable exclusives on the 64-LPID monitor |
| Storage | SF and SLC tags with SECDED and scrub, SLC data in 16 banks with SECDED over data and poison, PLRU and partition masks, allocation per request class (READ, READ_ONCE, WRITE, COPY_BACK, WRITE_EVICT, ATOMIC, STASH, CMO), line buffers in masked register-file macros with byte parity and a write-to-read bypass, the snoop command table in a register-file macro |
| Errors | Every error source of the register map logged with its line address on a lane of its own (SF and SLC tags, SLC data, write-back pool, subordinate responses including DMT reads by ReadReceipt and DWT writes, WriteDataCancel, malformed and non-cluster requests, line-buffer parity on both read ports), with counts, first-error record, overflow and interrupt; a subordinate RespErr passed in the requester's CompData or last response; after WriteDataCancel the requester's bytes have no effect and only dirty snoop data is written; way partitioning in four groups |
| Downstream | 64-entry table, DMT, DWT, ReadNoSnpSep, write-back pool, CleanSharedPersistSep with the subordinate's CompCMO and Persist separate or combined |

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
| `make formal` | SymbiYosys proofs of the FIFO, link, arbiters, ingress pool, LPID monitor and th_hazard, each with its property mirrored as SVA in a Verilator run |
| `make ci` | The targets above, lint, elaboration, tests and formal side by side, then mutants |
| `make mutants-all` | Every row of `dv/mutants/mutants.tsv` (outside CI) |
| `make acceptance` | 100,000 random requests on the hot set (full build) and on the wide set (reduced build), outside CI |
| `make perf` | The performance workloads of the specification (`dv/tests/cases/perf_tests.txt`) and their report table, outside CI (`make perf-report` prints the table again) |
| `make coverage` | Line and branch points per unit from the unit and top-level tests against 90%, outside CI (`COV_UNITS` and `COV_TOP` pick the tests) |
| `make mutants-prove` | The equivalence proofs of the mutant rows listed as equivalent (outside CI) |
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
load. Rows marked "earlier RTL" were measured before the persist, allocation
and maintenance flows and the SLC data-command queue were merged, and have
not been measured again. The performance figures of this release were taken
by hand on the full-build binary of `make test` with the plusargs of
`dv/tests/cases/perf_tests.txt`, as `make perf` runs them.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Uncontended SLC read hit, request flit to CompData | at most 14 cycles | 12 cycles | `make test` (slc_hit_latency) |
| DCT forwarding snoop, request flit to snoop flit, alone and during a 31-target invalidation | at most 8 cycles | 7 cycles | `make test` (dct_latency) |
| 50/50 read/write mix, SLC-resident hot set, lines at the requesters | at least 0.85 lines per cycle | 0.971 lines per cycle | `make perf` (perf_mix) |
| Longest wait from first retry, classes 0, 1 and 2, hot set, wide set and single-line convoy | 1,500 cycles | 139, 140, 138 (hot); 173, 165, 168 (wide, earlier RTL); 815, 226, 202 (convoy, earlier RTL) | `make perf` (perf_retry_hot, perf_retry_wide, perf_retry_convoy) |
| Longest wait from first retry, class 3, every cluster keeping one class-3 request open | 200 cycles | 121 cycles over 301 class-3 retries (classes 0 to 2: 142, 133, 138) | `make perf` (perf_retry_top) |
| SLC hit under memory-bound load, longest, not retried | at most 160 cycles | 30 cycles over 46 hits (1,763 retried hits waited up to 824), earlier RTL | `make perf` (perf_mem_hit) |
| 50/50 mix over 2^24 lines | none (0.71 bound from 64 downstream entries) | 0.296 lines per cycle | `make perf` (perf_mem_bound) |
| Copy-backs that evict dirty SLC lines | none | 0.275 data flits per cycle, earlier RTL | `make perf` (perf_copy_back) |
| Random requests from 32 clusters, hot set (full build) and wide set (reduced build), every read checked | 200,000 | hot set: 100,004 requests, 46,394 reads checked, 199,765 transactions sequence-checked, no error; wide set: 100,555 requests, 58,282 reads checked, 191,022 transactions sequence-checked, no error (both earlier RTL) | `make acceptance` commands, run by hand on the `make test` binaries |
| Worst slack at 2.22 ns, reduced build | 0 ps | -318.9 ps (inside th_mem, into its link transmitter) | `make synth` |
| Worst slack at 2.22 ns, full build | 0 ps | -1,022.6 ps (tracker replay pick through the P0 launch to the SF tag macro; -2,226.5 ps on earlier RTL through th_slc_data) | `make synth` |
| Reduced build size | 50,000 cells per unit | 456,698 cells, 76,781 flops, 139 macros; over the limit: th_tracker 77,900, th_mem 50,384 | `make synth` |
| Full build size | | 910,569 cells, 140,214 flops, 389 macros (th_tracker 306,469, th_dbuf 108,802, th_hazard 92,432, th_snoop 87,595 cells) | `make synth` |
| `make formal` | every proof and mirror passes | 9 of 10 rows pass: th_hazard proved by PDR at two trackers and its cover reached, three proofs bounded (depth 5, 8 and 12); the ingress pool mirror fails and is listed | `make formal` |
| Line and branch coverage per unit | 90% | met by 11 units on a subset of tests, earlier RTL; missed by th_tracker (85.2% line, 70.5% branch), th_home (75.0% branch), th_dbuf (88.2% branch) and the library modules (75.6% line) | `make coverage` on the subset in `doc/verification.rst` section 10 |
| Mutants | every row killed or proved equivalent, at most two waived | 30 live rows: 22 killed, 3 proved equivalent, 2 waived, 1 surviving (m12), 2 not run (m35, m37); 7 dropped because their lines were reworked | `make mutants-all` rows run one by one, `make mutants-prove` |
| `.ci/run` on a clean clone, 8-core machine | half an hour | 30 min 27 s with a full-build synthesis sharing the machine (222 tests passed, 3 listed as failing; 10 formal rows; 14 mutants killed) | `.ci/run` |
| Murphi models | no error, each under 300 s | pipeline models 300,546 states in 26 s and 631,582 in 64 s; th_protocol 10,908,084 states in 318 s and th_protocol_retry 10,230,628 in 290 s, at load 13 to 18, no error | `make model` (the message models run past the limit by hand) |

## Known issues

Each line gives the issue and its reason. Each failing test is listed as
xfail in `dv/tests/cases/top_tests.txt` with its reason.

1. With the CMO allocation class on, WriteNoSnpFullCleanSh leaves its newly allocated SLC copy dirty, where the CleanSh part must leave it clean (al_cmo fails).
2. With persist and combined write-plus-CMO requests drawn in the random mix (`+PERSIST_WEIGHT`), the sequence checker finds no row for a WriteBackFull or WriteCleanFull CleanShPerSep form that sends its persist CMO with no downstream write, nor for a WriteUniquePtlCleanSh written by DWT. Reads and the final image check pass, and whether the slice or the checker's table is wrong has not been decided from the specification (random_hot 253 and random_wide 254 fail). The hot and wide lines that must pass therefore do not draw these opcodes.
3. On the RTL before this release's merge, random_wide 216 with the 2 to 4 cycle mesh ended with an SLC way, filled for an atomic from a memory read, that held only the atomic's window and zeros. The same line passes on this release and the cause was not found, so it is listed as possible data corruption.
4. A set/way maintenance command holds no place in its line's queue. It is launched again after each tracker or write-back release, so under unbroken traffic to the line in its way BUSY can stay set as long as that traffic lasts. The th_hazard proof ties the maintenance input off, so the maintenance pass is covered by simulation only.
5. The block misses 450 MHz before placement. The tracker's replay pick drives the P0 launch and the SF tag macro address in one cycle, its 128-way step schedulers still pick and read the chosen entry in one cycle, th_mem's downstream picks act in the cycle they choose, and th_slc's victim choice runs from the tracker's partition group to the victim address within P2.
6. th_tracker (77,900 cells) and th_mem (50,384 cells) are over 50,000 cells in the reduced build, so `make pnr` has not been run.
7. The workloads of interface section 9.3 never retry a class-3 request. The 200-cycle class-3 bound is shown only by perf_retry_top, which keeps one class-3 request per cluster open.
8. A cluster's second and later retries of one class are aged from the previous grant to that cluster rather than from their own RetryAck, so they are outside the 1,500-cycle bound of interface section 7.3 (review finding R29).
9. th_age_arb is no longer used by the design. It stays in the file lists with its unit test and proof.
10. `make coverage` has run only on a subset of the tests, on earlier RTL, where four units miss 90%. Coverage is not in CI.
11. `make formal` proves th_hazard at two trackers with fixed ways, and bounds three proofs (age arbiter at 20 entries to depth 5, ingress pool to depth 8, LPID monitor to depth 12) because k-induction did not finish. The ingress pool's Verilator mirror fires th_ingress_pool's own a_free_busy assertion about 13 cycles after reset, which may be the harness's view of a held take, and is listed there as xfail.
12. Mutant m12 survives every test (a second owner of one line, which th_hazard's a_one_owner_per_line assertion forbids). m35 and m37 have not been run, and 14 rows keep kill results from earlier RTL.
13. th_protocol and th_protocol_retry take 290 to 318 s on a machine at load 13 to 18 and miss the 300-second limit of `make model` when the machine is busier. They have not been cut down.
14. The interface specification's table 2.4 and section 5 disagree on whether a cluster with a copy-back in flight may answer SnpOnce with SnpRespData I_PD; the sequence checker accepts it.
15. reg_pmem_windows failed on the reduced build because the subordinate model kept the unpersisted copy of a line that had left region 1 and returned it over the line's later DDR write. Up to that step every request reached the node that the programmed map gives, and the two overlap cases were not reached. The model now drops that copy, and the test has not been run since, so both of its lines are xfail.
15. With `+CB_RACE_PCT=100` and 6,000 requests (random_wide 61, not a listed line), the sequence checker gives the fill read of an allocated WriteEvictFull to a WriteUnique still waiting behind the line and reports six errors.
16. No directed test covers a WriteDataCancel of a full write over a dirty SLC copy or of an allocating write. A WriteBackPtl that allocates and receives data in state I now fills its way with the one read of its pass. No test reproduces the double read this replaced.
