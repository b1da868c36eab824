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
- `Makefile`: the lint, test and elab targets; `.ci/run`: the CI script.

## How to run

Tools: Verilator 5.052, slang, Verible (`verible-verilog-format`), Yosys with `read_slang`, GNU
make and g++; for synthesis and layout the OpenROAD flow scripts (`$FLOW_HOME`, platform
asap7), and Icarus Verilog for the gate-level test. All outputs go under `build/`.

```
make lint            # Verilator -Wall and slang per lint top and configuration; format, columns
make test            # build and run every registered test; ends with "N passed, M failed"
make test-one T=name # one test
make elab            # Yosys: no undriven net, unintended latch, combinational loop, multiple driver
make synth [CONFIG=name]  # synthesis (ASAP7) and corner timing; default the main configuration
make pnr             # layout of the smallest configuration (whole, or unit by unit)
make gls             # gate-level test of a synthesized netlist in Icarus (make gls-rtl: on RTL)
dv/mutants/run.sh dv/mutants/cells.tsv   # deliberate one-line faults, each on a copy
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

Built, and run end to end by the top-level tests in both configurations (`make test`):

- Slave ports (`rtl/port/`): AXI4 AR, AW, W, R, B with 8-bit IDs; INCR, WRAP and FIXED bursts
  up to 256 beats, narrow and unaligned transfers, split into one line request a cycle at
  64-byte boundaries; per-ID ordering tables in flops; a read reorder buffer of line slots
  allocated in AR order (32 per port in the main configuration) with bypass at its head, no
  interleaving inside a burst and back-to-back bursts; B once every line of a burst is done,
  with the worst response; a write collector of W beats and strobes per line (strobes outside
  the transfer are masked); AxUSER decode (PC hash, partition, no-prefetch) with the
  {port, ID} PC context on ports without a PC; exclusive and AXI5 atomic requests formed into
  line requests with their operands; acceptance held during the tag sweep after reset.
- Request crossbar (`rtl/xbar/`): XOR-fold bank hash, weighted round-robin per bank, credited
  bank queues, prefetch input served only when no port requests that bank. Response crossbar:
  256 bits a cycle per bank to the ports, per-port round robin among banks.
- Banks (`rtl/bank/`, `rtl/data/`, `rtl/mshr/`, `rtl/victim/`): four-stage tag pipeline with
  hazard checks against MSHRs, victim buffer, same-set passes and the replay queue; replay
  queue with per-line order; partition-masked tree pseudo-LRU; tag arrays with parity and a
  reset sweep; data arrays with (72,64) SECDED, one-pass read-modify-write for partial writes,
  corrected data returned and rewritten, SLVERR and poison on uncorrectable words; MSHR file
  (16 a bank, two reserved for demand, four secondary targets, merge buffer, full-line write
  miss without a memory read, no-allocate reads, fill latency per line); victim buffer (eight a
  bank) probed by every lookup until its write response returns.
- Memory interface (`rtl/mem/`): read ID = global MSHR index, R beats interleaved in any order
  and accepted every cycle, whole-line fills never backpressured; writebacks with write ID =
  global victim entry and a write-response ledger; writes win over reads past a victim-buffer
  high-water mark; SLVERR and DECERR carried to every merged target.
- Top level `gib_l2c_top` (`rtl/top/`) with flat ports in both configurations; units not built
  yet are absent and their outputs tied (see Known issues and `doc/integration.rst`).
- Verification (`dv/`): unit testbenches of the common cells, the port, the crossbars, the
  memory interface and the bank; a top-level testbench with AXI master agents on every port,
  an AXI memory slave model (latency, out-of-order and interleaved returns, error injection),
  a transaction-level reference model of the memory image, a scoreboard, covergroups and
  bound checkers on every AXI channel of the top.

## Measured results

Each figure is printed and checked by the test named, in the main configuration
(`datacenter_nvme`), run with `make test-one T=<name>` (or as part of `make test`):

| figure | target (requirements) | measured | test |
|---|---|---|---|
| read hit latency, AR handshake to first R beat, idle cache | at most 10 cycles | 10 cycles (worst over every port and bank) | `top_perf_hit_latency` |
| hit bandwidth, four ports, line reads over all banks | at least 85% of peak | 1.000 of peak on each port | `top_perf_hit_bw` |
| miss bandwidth on the master R channel, 150-cycle memory | at least 24 B/cycle | 24.92 B/cycle | `top_perf_miss_bw` |

Synthesis of the smallest configuration (`make synth CONFIG=dramless_client`, ASAP7, clock
2 ns, timed before placement without wire parasitics): 458,923 cells, 95,493 flops,
24 RAM macros, area 95,118 um2, worst setup slack +158.3 ps and hold slack +67.2 ps at the
slow corner, +504.8 ps and +7.5 ps at the fast corner. The layout (`make pnr`) and the main
configuration's synthesis have not completed (see Known issues).

## Known issues

Units and features not built yet, and what stands in their place at the top level
(`doc/integration.rst`, Units not built yet and tied outputs):

- Atomics and exclusives unit: the bank answers an exclusive read as a plain read with OKAY
  (never EXOKAY), does not perform an exclusive write and answers it OKAY, and answers every
  atomic SLVERR without writing.
- Prefetcher: no prefetch request is made; the banks' prefetch events have no sink.
- Maintenance engine: no maintenance operation is issued; the banks do not take maintenance
  operations yet.
- Power and quiesce controller: no clock gating (`test_en` unused), no retention, every way
  powered; `qacceptn` rises after the reset tag sweep and never falls, `qdeny` follows a low
  `qreqn` (every quiescence request is denied), `qactive` is 1. A tag sweep after a way
  power-up is not built either (latent while every way stays powered).
- Register block: APB `pready` 1, `prdata` 0, `pslverr` 1 on every access; `irq` 0;
  configuration registers are constants (every way for every partition, port weights 1,
  prefetch and clock gating off); error, prefetch and performance events have no sink.
- No `sw/` register header or driver yet.
- Coverage, formal and mutant targets are not in the flow yet; only the common cells'
  mutant table (`dv/mutants/cells.tsv`, run by `dv/mutants/run.sh`) has been run: 18 of 19
  killed, the survivor changes the RAM model only for an access in retention, which its
  checker forbids.

Tests listed in `dv/tests/known_failing.txt` (they run in `make test` and are reported apart):

- `bank_excl`, `bank_excl_client`: exclusive monitor not built.
- `bank_atomic`, `bank_atomic_client`: atomics not built.
- `bank_maint`, `bank_maint_client`: the bank does not take maintenance operations yet.
- `bank_eccwr`, `bank_eccwr_client`: a partial write hit on a clean line with an
  uncorrectable word answers SLVERR and leaves the line dirty with the word poisoned, instead
  of re-fetching the line as the error table says (open defect in the bank).

Targets and sign-off not met or not measured:

- `make pnr` of the smallest configuration has not completed: the synthesized top has
  about 459,000 cells, so the layout runs unit by unit. Of two attempts, the first was cut
  off by a machine restart during synthesis; the second reached global placement of the bank
  unit (188,485 cells, about 37,000 flops; +95.2 ps setup slack before placement) and had not
  converged after 35 minutes when it was stopped, with four units still to go; no unit has a
  routed result. Most of the flops hold whole
  lines in queues and buffers (MSHR merge buffers, replay queue and bank input queue entries,
  port reorder buffers, tag RAMs below the macro threshold); moving those payloads into RAMs
  is the RTL fix.
- Gate-level simulation (`make gls`, Icarus, every flop and RAM word X at the start) of the
  synthesized smallest configuration fails. On a netlist of the current RTL it leaves reset
  with every control output known, completes a full-line write, a read hit and a read miss
  with its fill, and then, in the partial write that follows, `m_arvalid` and `s_bvalid` go
  X (cycle 192); the X source is not yet found. (An earlier netlist went X at cycle 114
  through unreset per-way flags of the tag pipeline, which are now reset.) The same
  testbench passes on the RTL (`make gls-rtl`).
- `make synth` of the main configuration has not been run; of its units only the port has
  been synthesized in that configuration (`make synth-unit UNIT=port CONFIG=datacenter_nvme`:
  worst setup slack +36.9 ps at the slow corner before placement, on the R scheduler). Paths
  to watch there, from the smallest configuration's timing and a design review: `s_wready`
  through the crossbar ready chain, the request ready chain from the crossbar into slot
  allocation, the response path from the banks through the response crossbar into the
  reorder buffer, and the T4 victim selection into the data RAM enables.
- The read-hit latency is measured with clock gating absent; the budget's case of a bank
  already gated is not measured.
- The miss-bandwidth margin is small (24.92 against 24 B/cycle); the bank drains its fill
  responses one fill at a time.
- CI time: `.ci/run` on a clean clone with an empty HOME, on two cores, took 27.4 minutes
  against the ten-minute aim (lint 29 s, test 1,221 s, elab 391 s). The test builds
  dominate: 31 Verilator models take about 2,180 s of build time, the main configuration's
  top-level testbench alone about 590 s, against 123 s of simulation in all; elab of the
  main configuration takes about 6.5 minutes, most of it in Yosys' structural check.

Behaviour to know:

- The memory interface has at most one master address valid at a time: an AR the slave
  holds off delays the next writeback's AW and the other way round.
- The request crossbar takes each port's flits in order, so a port whose head flit waits for
  a bank's credit blocks its later flits to other banks.
- Open questions in the specification: whether a FIXED exclusive burst of more than one beat
  is exclusive (the port treats it as not exclusive), and how many R beats an illegal load,
  swap or compare atomic returns.
