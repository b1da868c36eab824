# Gibraltar-L2C

Gibraltar-L2C is a shared level-2 cache IP in hand-written SystemVerilog for the firmware cluster
of an SSD controller. Its specification: 1 MiB, 16-way, four banks, non-blocking with 64
outstanding misses; six AXI4 slave ports (128-bit, 8-bit IDs, exclusive access and AXI5 atomics)
in front of one 256-bit AXI4 master toward the DRAM controller; SECDED ECC on the data array; a
delta prefetcher trained on both requester PC and physical page; maintenance by address range,
by set/way and for the whole cache, and way shutdown; clock gating and SRAM retention; an APB4
register port with interrupt, and an AMBA Q-channel for quiesce. Sizes come from named
configurations (below); the reference implementation flow is ASAP7 with its SRAM macros. What is
built and tested so far is listed under "Features that work today".

## Block diagram

```
 AXI4 slave x6        +-------------------+  line requests  +------------------+
 -------------------->| port interface x6 |---------------->| request crossbar |<-------+
 <--------------------| split, order, ROB |                 | hash, WRR, credit|        |
   R, B               +-------------------+                 +------------------+        |
                                ^                                     |           prefetch
                                | read data, write done               v           requests
                      +-------------------+                 +------------------+        |
                      | response crossbar |<----------------| bank x4          | events |
                      +-------------------+                 |  tag pipeline    |---+    |
                                                            |  data and SECDED |   v    |
 APB4 --> [register block, pclk/clk CDC] --config/status--> |  MSHR file       | +------------+
 irq  <--                                                   |  victim buffer   | | prefetcher |
 Q-channel <--> [power and quiesce controller] --gates,---> |  replay queue    | | history,   |
                 retention, port hold                       |  atomics, excl.  | | delta table|
                [maintenance engine] --ops, locks---------> |                  | +------------+
                                                            +------------------+
                                                     misses,  |            ^  fills,
                                                  writebacks  v            |  write done
                                                            +------------------+
 AXI4 master (DRAM) <-------------------------------------->| memory interface |
                                                            +------------------+
```

Each bank holds the tag pipeline, the tag and data arrays with ECC, the MSHR file, the victim
buffer, the replay queue and the atomics and exclusives unit. The prefetcher, maintenance
engine, power and quiesce controller, register block and memory interface are shared. Units meet
through SystemVerilog interfaces with modports; the top level (gib_l2c_top) has flat ports.

## Configurations

A configuration is selected by name with the CONFIG parameter (`-GCONFIG='"name"'`); the values
are the named parameter sets of `rtl/pkg/gib_pkg.sv`.

| parameter                          | datacenter_nvme (main) | dramless_client (smallest) |
|------------------------------------|------------------------|----------------------------|
| capacity                           | 1 MiB                  | 32 KiB                     |
| banks x ways x sets per bank       | 4 x 16 x 256           | 2 x 4 x 64                 |
| slave ports, data width            | 6, 128-bit             | 2, 64-bit                  |
| master data width                  | 256-bit                | 64-bit                     |
| MSHRs per bank (demand reserve)    | 16 (2)                 | 4 (2)                      |
| secondary targets per MSHR         | 4                      | 4                          |
| victim buffer entries per bank     | 8 (high water 6)       | 2 (high water 2)           |
| partitions                         | 8                      | 2                          |
| history buffer entries             | 256                    | 32                         |
| read / write slots per port        | 32 / 16                | 8 / 4                      |
| ordering-table IDs per port        | 16                     | 4                          |
| bank queue depth / replay depth    | 8 / 16                 | 4 / 8                      |
| prefetch queue / prefetch buffer   | 8 / 16                 | 4 / 16                     |
| ports with a PC in AxUSER          | 0-3                    | 0                          |
| exclusive monitor entries per bank | 8                      | 2                          |
| delta table sets x ways            | 64 x 4                 | 16 x 2                     |

## Repository layout

- `rtl/pkg/`: shared package with the fixed definitions, flit formats and named configurations.
- `rtl/if/`: unit interfaces with modports.
- `rtl/common/`: common cells (FIFOs, arbiters, RAM and clock-gate wrappers, synchronizers,
  SECDED).
- `rtl/<unit>/`: one folder per unit (port, xbar, bank, data, mshr, victim, mem, top, ...), each
  with its `.f` file list.
- `dv/`: testbench (agents, reference model, scoreboards, checkers bound to the RTL, tests);
  `dv/tests/mk/` holds the test registration fragments, `dv/tests/known_failing.txt` the
  known-failing tests.
- `doc/`: specification (reStructuredText).
- `syn/`: synthesis and layout settings.
- `lint/`: Verilator waiver files (`*.vlt`), slang options (`slang.flags`), Verible format options
  (`verible-format.flags`), elaboration checks (`elab.ys`) and lint registration fragments
  (`lint/mk/`).
- `sw/`: register header and driver.
- `Makefile`: the lint, test and elab targets; `.ci/run`: the CI script.

## How to run

Tools: Verilator 5.052, slang, Verible (`verible-verilog-format`), Yosys with `read_slang`, GNU
make and g++. All outputs go under `build/`.

```
make lint            # Verilator -Wall and slang per lint top and configuration; format, columns
make test            # build and run every registered test; ends with "N passed, M failed"
make test-one T=name # one test
make elab            # Yosys: no undriven net, unintended latch, combinational loop, multiple driver
```

Add `-j$(nproc)` to run the checks in parallel. The Makefile header describes how a lint top or
a test is registered.

The test command line that CI uses:

```
make test
```

CI (`.ci/run`) checks the tools and runs `make lint`, `make test` and `make elab`, each with
`-j$(nproc)`.

## Features that work today

Filled in as units land.

## Measured results

Filled in as units land.

## Known issues

Filled in as units land.
