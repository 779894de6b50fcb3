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
               |            |            |              |             |
 tx_rsp <------+------------+      th_snoop --> tx_snp  th_mem --> tx_req
 rx_rsp ---> th_rsp_route          (fan-out, gather)    (64 downstream,
 rx_dat ---> th_dat_route --> th_dbuf (line buffers) <--> th_slc data     write-back pool)
                                 |        th_atomic
                                 +--> th_dat_tx --> tx_dat
 APB4 ----> th_regs --> o_irq
```

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, flit layouts, opcodes, every flow's message sequence, ordering, retry, targets |
| `doc/microarchitecture.rst` | Units, pipeline, storage formats, budgets |
| `doc/registers.rst` and `sw/th_home_regs.h` | Register map and its C header |
| `doc/design_review.rst` | Review findings, fixes and the tests that cover them |
| `doc/protocol_model.rst` | The Murphi models of the protocol and the main pipeline |

## Build and test

The tools are Verilator 5.052, slang and Yosys with `read_slang`, as
installed on the flow machines. The test command is `make ci`, which runs the
three targets below and is what `.ci/run` calls.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full build (`th_home`) and the reduced build (`th_home_reduced`) |
| `make test` | Every unit and top-level test listed in `dv/tests/cases/`, on fixed seeds |
| `make elab` | Yosys reads both builds and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make model` | The Murphi models with rumur (outside CI; installs nothing itself, needs the `rumur` package) |

## Status

This section is filled in from measured results only.
