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
| Front end | Request checks, error responder for malformed and non-cluster requests, QoS reservations with hardware floors, RetryAck and oldest-first PCrdGrant with an age limit |
| Pipeline | P0 to P3 with the same-set interlock, bank write buffers, locked-way masks, SF back-invalidation, dirty SLC victims through the write-back pool, parking on internal trackers, write-back entries and SF ways, tag scrub and replay |
| Flows | Shared, unique and once reads with DCT and its fallback, DMT and ReadNoSnpSep; WriteUnique and WriteNoSnp, full and partial, with DWT, ordered writes and WriteDataCancel; WriteBackFull, WriteBackPtl, WriteCleanFull, WriteEvictFull and WriteEvictOrEvict; CleanUnique, MakeUnique, Evict, StashOnce; CleanShared, CleanInvalid, MakeInvalid |
| Storage | SF and SLC tags with SECDED and scrub, SLC data with SECDED over data and poison, PLRU and partition masks |
| Units wired in, flows pending | th_atomic (operand store and ALU) and th_excl (exclusive monitor) are complete and unit-tested; the tracker does not use them yet |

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
calls.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full build (`th_home`) and the reduced build (`th_home_reduced`), waivers in `rtl/th_lint.vlt` and in the RTL with their reasons |
| `make test` | Every unit and top-level test in `dv/tests/cases/unit_tests.txt` and `top_tests.txt`, on fixed seeds, through `dv/run_tests.sh` |
| `make elab` | Yosys reads both builds and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make mutants` | The mutants of `dv/mutants/ci_set.txt` (one-line faults applied to a copy of the RTL) against their tests |
| `make ci` | The four targets above |
| `make mutants-all` | Every row of `dv/mutants/mutants.tsv` (outside CI) |
| `make model` | The Murphi models (outside CI, needs the Debian package `rumur`) |
| `make synth` | Both builds synthesized for ASAP7 with the platform's fake SRAM macros and a pre-placement timing estimate (outside CI, about 80 minutes) |

CI runs the top-level tests on short request counts. The mutation table holds
deliberate test bugs only, each applied to a copy of the RTL under `build/`.

## Measured results

Each figure names the target that produced it. Timing and size come from
`make synth`, a pre-placement estimate at the slow corner with no wire load.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Uncontended SLC read hit, request flit to CompData | at most 14 cycles | 10 cycles | `make test` (slc_hit_latency) |
| DCT forwarding snoop, request flit to snoop flit, alone and during a 31-target invalidation | at most 8 cycles | 7 cycles | `make test` (dct_latency) |
| Random requests from 32 clusters, hot set and wide set, every read checked | 200,000 | 100,004 and 100,553 requests passed, both on the reduced build with the settings of `make acceptance` (which runs the hot set on the full build; not yet run that way) | `make acceptance` |
| Worst slack at 2.22 ns, reduced build | 0 ps | -665 ps | `make synth` |
| Worst slack at 2.22 ns, full build | 0 ps | -2,418 ps | `make synth` |
| Reduced build size | | 627,860 cells, 92,720 flops, 83 macros | `make synth` |
| Full build size | | 1,595,333 cells, 224,429 flops, 347 macros | `make synth` |
| Murphi message and pipeline models, four configurations | no error, each under 300 s | no error, 7.8 to 12.0 million states, 118 to 268 s | `make model` |

## Known issues

Each line gives the issue and its reason.

1. Atomics, exclusive stores and non-snoopable exclusives, WriteNoSnpZero and WriteUniqueZero, WriteUniqueFullStash, the combined write-plus-CMO forms and the persistent CMOs are answered with NDERR and change nothing, because their tracker flows are not built yet (th_atomic and th_excl are complete but unused).
2. The READ, READ_ONCE, WRITE, STASH and CMO allocation classes are ignored, so only copy-backs allocate in the SLC, because allocating reads and writes are not built yet.
3. Set/way maintenance is not built in the tracker, so a command never runs (test reset_maint fails and is listed).
4. An SLC data error logs the SLC set and way instead of the line address, because the data banks hold no tag (test err_single fails and is listed).
5. Timing misses 450 MHz by 665 ps (reduced) and 2,418 ps (full) in `make synth`, with the worst paths starting at the tracker's round-robin arbiters and crossing units in one cycle; the ingress grant choice is about 30 gate levels.
6. The reduced build has 92,720 flops against the 56,000 the plan estimated, and th_dbuf alone (208,598 cells) is past what `make pnr` can route unit by unit on these machines, so `make pnr` has not been run.
7. Two arrays over 4,096 bits stay in flops (th_dat_route's receive buffer in both builds, th_snoop's command table in the full build), which ORFS synthesis refuses.
8. The class-3 retry bound of 200 cycles cannot be shown for a single-line convoy carrying class-3 requests while aged retries exist (interface specification section 7.3), and the per-class retry waits, the 0.85 lines-per-cycle mix and the memory-bound figure are not measured yet.
9. The design-review cases R2, R5, R7, R8, R9, R11 and R15 to R19 have no directed test yet.
10. The unit test of th_snoop at 128 trackers misses one coverage floor (a response and a data flit for one tracker in one cycle) and is listed as failing.
11. The error responder has no time-out, so a node that never sends the write data it owes blocks rx_req.
12. The limit of persistent-memory region 1 cannot be set to the top of the address space, so its last line is not persistent.
13. Coverage and formal targets are not built yet.
14. The pipeline model's rule that a write-back entry records its line's SF way (doc/protocol_model.rst, rule 12) is not in the RTL: th_hazard compares an SF victim with every entry instead, which does not lock the SF way of a line whose chain is a write-back entry followed by waiters, so a victim choice can fall on that line before the first waiter replays. This can break single-writer/multiple-reader for that line and needs the record in th_hazard.
15. The directed tests that doc/protocol_model.rst section 7 derives from the model's counterexamples are not written yet.
16. The mutants of th_tracker, th_mem, th_ingress and th_home are drawn but not yet run in CI.
17. `.ci/run` took 33 minutes on an 8-core machine shared with other builds, above the ten-minute aim, mostly in Verilator C++ builds of the full and reduced slice and of the mutant copies.
