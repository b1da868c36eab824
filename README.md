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
| write data buffer entries per bank | 16                     | 4                          |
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
- `rtl/<unit>/`: one folder per unit (port, xbar, bank, data, mshr, victim, atomic, mem,
  prefetch, maint, pwr, regs, top), each with its `.f` file list.
- `dv/`: testbench (agents, reference model, scoreboards, checkers bound to the RTL, tests);
  `dv/tests/mk/` holds the test registration fragments, `dv/tests/known_failing.txt` the
  known-failing tests.
- `doc/`: specification (reStructuredText).
- `sw/`: C register header and a small driver (built by `make lint` with gcc
  `-Wall -Wextra -Werror`).
- `syn/`: synthesis and layout settings.
- `lint/`: Verilator waiver files (`*.vlt`), slang options (`slang.flags`), Verible format options
  (`verible-format.flags`), elaboration checks (`elab.ys`) and lint registration fragments
  (`lint/mk/`).
- `Makefile`: the lint, test and elab targets; `.ci/run`: the CI script.

## How to run

Tools: Verilator 5.052, slang, Verible (`verible-verilog-format`), Yosys with `read_slang`, GNU
make and g++; SymbiYosys (`sby`, with `yosys-smtbmc` and Yices) for the proofs; for synthesis
and layout the OpenROAD flow scripts (`$FLOW_HOME`, platform
asap7), and Icarus Verilog for the gate-level test. All outputs go under `build/`.

```
make lint            # Verilator -Wall and slang per lint top and configuration; format, columns
make test            # build and run every registered test; ends with "N passed, M failed"
make test-one T=name # one test
make elab            # Yosys: no undriven net, unintended latch, combinational loop, multiple driver
make synth [CONFIG=name]  # synthesis (ASAP7) and corner timing; default the main configuration
make pnr             # layout of the smallest configuration (whole, or unit by unit)
make gls             # gate-level test of a synthesized netlist in Icarus (make gls-rtl: on RTL)
make formal          # SymbiYosys proofs of small control blocks (dv/formal/)
make coverage        # line, branch and test-plan cover points of rtl/ (every test, instrumented)
make mutants         # deliberate one-line faults (dv/mutants/*.tsv), each on a copy
```

Add `-j$(nproc)` to run the checks in parallel; the C++ compile jobs of the test builds share
make's job server, so `-jN` bounds the whole run to N jobs. The Makefile header describes how a
lint top or a test is registered.

A testbench is built once per configuration and chooses its test at run time from the test's
arguments (`<test>_ARGS` in `dv/tests/mk/`): `+test=NAME` selects the test of a unit or
top-level testbench; `+port=N` the port index of a port test (port 0 or the last port of the
configuration, both held by `tb_gib_ports`); and `+test=<cell>` the common cell, whose
testbenches all sit in one build (`tb_gib_common`). To rerun a built test by hand, run its
simulator `build/test/model/<model>/obj/sim` with the same arguments
(`build/test/<test>/build.log` links into the model's folder).

The test command line that CI uses:

```
make test
```

CI (`.ci/run`) checks the tools and runs `make elab`, `make test`, `make lint` and `make formal`
together in one `make -k -j$(nproc) --output-sync=target elab test lint formal`, so that they
share the cores; each still prints its own summary, and CI fails if any of them fails.

## Features that work today

Built, and run end to end by the top-level tests in both configurations (`make test`):

- Slave ports (`rtl/port/`): AXI4 AR, AW, W, R, B with 8-bit IDs; INCR, WRAP and FIXED bursts
  up to 256 beats, narrow and unaligned transfers, split into one line request a cycle at
  64-byte boundaries; per-ID ordering tables; a read reorder buffer of line slots allocated in
  AR order (32 per port in the main configuration) whose data sits in a 1R1W RAM read one beat
  ahead, with a bypass for the head slot, no interleaving inside a burst and back-to-back
  bursts; B once every line of a burst is done, with the worst response; a write collector of
  W beats and strobes per line whose line data travels beside the request header; AxUSER
  decode (PC hash, partition, no-prefetch) with the {port, ID} PC context on ports without a
  PC; exclusive (including FIXED exclusives of up to one line) and AXI5 atomic requests
  formed into line requests with their operands; acceptance held during the tag sweep.
- Request crossbar (`rtl/xbar/`): XOR-fold bank hash, weighted round-robin per bank
  (weights from the register block), two credit pools per bank (request queue entries and
  write data buffer entries: a write leaves only with both, reads pass a write that waits for
  a data credit), prefetches served only when no port requests that bank. Response crossbar:
  256 bits a cycle per bank to the ports.
- Banks (`rtl/bank/`, `rtl/data/`, `rtl/mshr/`, `rtl/victim/`, `rtl/atomic/`): four-stage
  tag pipeline carrying headers and buffer indices only; a write data buffer per bank (1R1W
  RAM, 16 entries main, 4 smallest) allocated at bank entry; hazard checks against MSHRs, the
  victim buffer, same-set passes, atomic line locks and the replay queue; partition-masked
  tree pseudo-LRU; one tag RAM per bank holding every way of a set, with parity and a reset
  sweep; data arrays with (72,64) SECDED, one-pass read-modify-write, corrected data returned
  and rewritten, a partial write to a clean line with an uncorrectable word re-fetches the
  line and merges; SLVERR and poison on uncorrectable words of dirty lines; MSHR file (two
  reserved for demand, four secondary targets, merge and fill slot RAMs, full-line write miss
  without a memory read, no-allocate reads, fill latency per line) released when the fill is
  written, fill responses overlapping the next fill; response and victim lines in one RAM;
  victim buffer probed by every lookup until its write response returns.
- Atomics and exclusives unit in every bank (`rtl/atomic/`): AtomicStore and AtomicLoad (ADD,
  CLR, EOR, SET, SMAX, SMIN, UMAX, UMIN, both endiannesses, 1 to 8 bytes), AtomicSwap (1 to
  8 bytes) and AtomicCompare (2 to 32 bytes) executed at the home bank as read, compute,
  write under a line lock (two lock entries, so back-to-back atomics to different lines run
  at one per four cycles; an atomic enters the pipeline only when a lock entry is sure, and
  requests to a locked line wait for its release), atomics on misses and behind victims,
  illegal forms answered SLVERR without writing (R beats exactly when AWATOP[5] is set,
  reserved type-11 encodings included); exclusive monitor (`CFG.excl_entries` entries of {port, ID,
  64-byte granule}, oldest replaced first) with EXOKAY.
- Maintenance: the engine (`rtl/maint/`) takes clean, invalidate and clean-invalidate by
  address range (split per bank), by set and way and for the whole cache, and way shutdown
  and power-up, from the register block; the banks take its steps in the tag pipeline after
  fills and replays (dirty lines written back through the victim buffer, an invalidate of a
  dirty line discards it); a shut-down way's RAMs are powered down by the power controller
  and its tags swept at power-up; a miss whose enabled ways are all off allocates in the ways
  that are on.
- Memory interface (`rtl/mem/`): read ID = global MSHR index, R beats interleaved in any order
  and accepted every cycle, whole-line fills never backpressured; writebacks with write ID =
  global victim entry and a write-response ledger; AR and AW/W channels independent (a
  memory that holds ARREADY low does not stop writebacks); no new AR while a victim buffer is
  at its high-water mark and a writeback waits; SLVERR and DECERR carried to every merged
  target.
- Prefetcher (`rtl/prefetch/`): history ring with per-PC and per-page backward links and
  index tables, delta trainer on demand fills and first hits to prefetched lines (latest
  timely request time, walk of both chains), one delta table split between PC and page
  contexts by the index transform, confidence by cross-multiplication, sort and merge of the
  PC and page deltas, up to eight issued per trigger at MRU or LRU insertion, 4 KiB page
  limit, duplicate filter, prefetch queue and 16-entry prefetch buffer, per-epoch accuracy
  throttle with recovery; events the trainer cannot take are dropped and counted.
- Register block (`rtl/regs/`, map in `doc/registers.rst`): APB4 in `pclk` crossing into
  `clk` through the handshake synchronizer; identity, configuration of every unit (partition
  way masks, port weights, prefetch enable and thresholds, clock-gate, retention and quiesce
  settings, way enables), maintenance command and status, error logs per kind with counters,
  first-error capture and overflow, interrupt status (W1C), enable and raw, 48-bit
  performance counters with snapshot and clear; `irq` from a `pclk` flop. `sw/` holds the C
  register header and a driver (maintenance, way shutdown, quiesce policy, error logs,
  counter snapshot).
- Power and quiesce controller (`rtl/pwr/`), wired at the top: every bank runs on its own
  gated clock and the prefetcher on another (one `gib_clock_gate` each, idle counters, early
  wake from the ports' registered bank decode, so a gated bank costs no hit latency; gating
  is on after reset); SRAM retention on long idle and on quiesce with the programmable wake
  time; way power from the way enables and the maintenance engine's way shutdown (a shut-down
  way's RAMs lose power); Q-channel device states (run, request, stopped, exit, denied,
  continue) with QREQn synchronised into `clk`, drain of every port's accepted transactions,
  deny while requests wait (policy), clean-first or retain-dirty policy through the
  maintenance engine, per-bank dirty-line status; QACTIVE from the ports' pending work
  (`qactive` has a path from `s_arvalid`/`s_awvalid`, to be constrained at integration).
- Top level `gib_l2c_top` (`rtl/top/`) with flat ports in both configurations; no unit is tied
  off.
- Verification (`dv/`): unit testbenches of the common cells, the port, the crossbars, the
  memory interface, the bank, the prefetcher, the register block, the atomics unit, the
  maintenance engine and the power controller, each with its reference model; a top-level
  testbench with AXI master agents on every port, an AXI memory slave model, APB and
  Q-channel agents, a transaction-level reference model of the memory image, atomic and
  exclusive models, a scoreboard, covergroups, probes with cover counters for the races, and
  bound checkers on every AXI channel of the top. Formal proofs (`make formal`) of the bank
  credits, the MSHR allocator, the prefetch buffer, the Q-channel state machine and the
  crossbar arbiter, each property also run in Verilator (`fv_sim`); coverage (`make
  coverage`); deliberate-fault tables (`make mutants`).

## Measured results

Each figure is printed and checked by the test named, in the main configuration
(`datacenter_nvme`), run with `make test-one T=<name>` (or as part of `make test`):

| figure | target (requirements) | measured | test |
|---|---|---|---|
| read hit latency, AR handshake to first R beat, idle cache | at most 10 cycles | 10 cycles (worst over every port and bank) | `top_perf_hit_latency` |
| hit bandwidth, four ports, line reads over all banks | at least 85% of peak | 1.000 of peak on each port | `top_perf_hit_bw` |
| miss bandwidth on the master R channel, 150-cycle memory | at least 24 B/cycle | 25.42 B/cycle | `top_perf_miss_bw` |
| write throughput, four ports of full-line writes to resident lines | at least the 1.000 lines/cycle of the design before the write data buffer | 1.000 lines/cycle (W-channel peak) | `top_perf_wr_bw` |
| prefetch benefit on the project's four-core kernel (`dv/tests/cases/`) | demand misses down at least 40%, accuracy at least 70% | 43.5% fewer demand misses at 99.1% accuracy (prefetcher on its gated clock) | `top_perf_prefetch` |
| read hit latency with clock gating on and the bank's gate closed before each AR | at most 10 cycles | 10 cycles | `top_perf_hit_latency_gated` |
| bank clock gated after the last activity, default setting (every bank and the prefetcher) | at most 16 cycles | 9 cycles | `top_perf_clock_gate` |
| QREQn low to QACCEPTn low, clean idle cache (both quiesce policies) | at most 64 cycles | 8 cycles | `top_perf_qaccept` |
| back-to-back atomics to different lines of one bank, per cycle in which an atomic waits at the bank | at least 1 per 4 cycles | 0.2500 (1,440 atomics; smallest configuration also 0.2500) | `top_perf_atomic` |
| whole-cache clean of a clean cache (maintenance chapter: sets + 8 cycles per bank) | at least one set per cycle per bank | 264 cycles for 256 sets (0.970 sets/cycle, on the chapter's limit) | `top_maint_whole` |
| whole-cache clean of a dirty cache | limited by the master write bandwidth | 31.95 B/cycle, 0.998 of the 32 B/cycle W peak | `top_maint_whole` |

Synthesis (ASAP7, clock 2 ns, timed before placement without wire parasitics):

- Smallest configuration, whole block (`make synth CONFIG=dramless_client`, units kept as
  blocks for the per-unit figures; tree of this release before its last atomics changes):
  251,732 cells, 36,856 flops, 157 RAM macros (18 fakeram7_64x256, 8 fakeram7_128x64, 123
  fakeregfile_32x46, 8 fakeregfile_64x64), area 76,194 um2. Per unit: bank 74,436 and 74,451
  cells (9,650 flops, 62 macros each); port 19,224 and 18,463; prefetcher 34,755; register
  block 13,532; memory interface 8,506; request crossbar 5,159; response crossbar 769; top
  glue with the power controller and maintenance engine 2,437. Timing: worst setup slack
  -142.1 ps at the slow corner (26 endpoints, the bank response buffer's read schedule into
  the other bank's response RAM address, see Known issues), hold +47.9 ps; fast corner setup
  +539.0 ps, hold -1.9 ps on register-file macro inputs before clock-tree synthesis.
- Main configuration, whole block (`make synth`, the tree at the start of this release: before
  the power controller was wired and before the response-buffer retiming; 104 minutes with
  technology mapping in three parallel jobs): 982,590 cells, 136,044 flops, 524 RAM macros (136
  fakeram7_256x256, 136 fakeram7_256x32, 219 fakeregfile_32x46, 29 fakeregfile_64x64, 4
  fakeregfile_128x64), area 577,096 um2. Per unit: bank 157,911 to 159,060 cells (21,396
  flops, 117 macros) each of four; port 37,638 to 38,562 each of six; prefetcher 64,490;
  request crossbar 18,956; register block 16,230; memory interface 10,721; response crossbar
  5,162; top glue 2,965. Timing: worst setup slack -631.2 ps at the slow corner (36,074
  failing endpoints over both corners; the ten worst from the bank response buffer's read
  pointer `u_rsp.frp_q` through the response crossbar into a port's reorder buffer), hold
  +47.9 ps; fast corner setup +422.4 ps (input-to-ready paths), hold -1.9 ps on register-file
  macro inputs before clock-tree synthesis.
- Gate-level (`make gls`, Icarus, the smallest configuration's synthesized netlist started
  from X): passes; reset leaves every control output known and the directed write/read
  sequence on port 0 matches.

Layout (`make pnr-unit UNIT=<unit>`, smallest configuration, stock OpenROAD flow, timed after
routing with extracted parasitics at both corners; run on this release's first tree, whose
memory interface, crossbars and register block are unchanged since):

| unit | cells | result | setup WC / BC | hold WC / BC |
|---|---|---|---|---|
| memory interface (`mem_if`) | 8,602 | routed, 0 router violations | +453.7 / +636.5 ps | +92.2 / +46.8 ps |
| register block (`regs`, clk and pclk) | 13,531 | routed, 0 router violations | +1,020.5 / +1,208.6 ps | +89.0 / +45.4 ps |
| request crossbar (`req_xbar`, die sized for its 3,029 pins) | 5,159 | routed, 0 router violations | +303.0 / +558.7 ps | +107.1 / +53.1 ps |
| response crossbar (`rsp_xbar`) | 769 | run started, not finished for this release | - | - |
The bank, port and prefetcher were not laid out (see Known issues).

Verification figures:

- `make formal`: 5 proofs (7 tasks) by k-induction, all pass, in about 35 s; `fv_sim` runs the
  same properties in Verilator.
- `make coverage` (every registered test on instrumented models, 21 minutes at `-j2`): lines
  99.0% (3,668 of 3,705), branches 98.5% (1,584 of 1,608) of `rtl/`, 109 lines and 56
  branches excluded with reasons (`dv/coverage/exclusions.txt`), test-plan cover points 35 of
  35 hit. Verilator counts statements in procedural blocks and `?:` arms only, not the about
  1,100 continuous assignments; toggle coverage is not measured.
- `make mutants`: RTL table (`dv/mutants/rtl.tsv`, 30 faults over 12 unit folders, 15 in
  control logic) 29 killed and 1 proved equivalent; common cells (`dv/mutants/cells.tsv`, 19)
  18 killed and 1 waived with its reason. The mutant tables are deliberate test bugs, each
  applied to a copy only.

## Known issues

Tests listed in `dv/tests/known_failing.txt` (they run in `make test` and are reported apart):

- `top_apb_config_client`: in the smallest configuration no AXI stimulus keeps a heavily
  weighted port requesting bank 0 at every grant (with writes its 4 write slots equal the
  bank's 4 write data buffer entries; with single-beat reads, now used, its 8 read slots run
  out), so the test's premise (both ports requesting in at least 95% of the grants) fails at
  0.74, while the measured shares (0.679 and 0.265 for weights 3:1 and 1:4) are within the
  tolerance. A per-cycle trace at the crossbar shows the weighted round-robin as specified,
  and the arbiter's no-starvation bound is proved (`make formal`).

Targets and sign-off not met or not measured:

- Cell budget (architecture, Storage: at most 200,000 cells for the smallest configuration
  and 60,000 for a unit laid out on its own) is missed after two attempts: the datapath
  redesign took the block from 458,923 to 357,809 cells and mapping arrays above 511 bits onto
  register-file macros to 233,580 (the best figure, before the atomics unit and the
  maintenance steps were in the bank); this release's tree gives 251,732. The bank is the
  unit over its limit (74,436 cells in the whole-block run; 71,521 alone on the earlier tree,
  of which the atomics unit is about 18,600).
- Setup timing before placement (smallest configuration): -142.1 ps at the slow corner on
  26 endpoints, from the bank response buffer's read-schedule register (`u_rsp.frp_s_q`)
  through the response crossbar's ready into the other bank's response RAM read address. The
  second attempt (head decode and next read precomputed in registers, a copy of the pointer
  for the schedule) met it at +45.8 ps on one tree and misses it on the final one: the last
  two gates drive the address pins of 12 register-file macros, which technology mapping
  sizes without their load. Driving the macro address from a register needs a read one cycle
  earlier; not done. Fast-corner hold -1.9 ps on macro inputs before clock-tree synthesis
  (repaired in layout, as the routed units show).
- `make pnr` is not complete: the memory interface, the register block and the request
  crossbar are routed with no router violation and no negative slack at either corner (the
  crossbars' first runs stopped at pin placement, their die too small for their pins; the
  response crossbar's rerun with a pin-sized die did not finish for this release); the bank
  (74,000 cells, over the 60,000 a unit may have, and about 18 GB and several hours of
  routing by the tool notes), the port and the prefetcher were not laid out in this release.
- Main configuration timing before placement: -631.2 ps at the slow corner on the bank
  response-buffer path (measured on the tree before this release's retiming of that path,
  which the smallest configuration shows is not enough); the ten worst paths and the figures
  are under Measured results. Its synthesis takes 104 minutes, almost all technology mapping
  of the four banks: each bank's tag pipeline maps slowly because the pseudo-LRU state
  (`gib_plru`, 256 sets x 15 bits, 3,840 flops read at two indices) is in flops, under the
  wrappers' 4,096-bit limit; moving it into a RAM wrapper is not done.
- CI time: `.ci/run` on a clean clone with an empty HOME, pinned to two cores of a loaded
  machine, passed in 919 s (15.3 minutes: lint 88 of 88, test 374 passed with 1 known
  failing, elab 2 of 2, formal 5 of 5) against the ten-minute aim, after two attempts (27.4
  minutes before the first, 20.0 after it; this release adds the unit builds at -Og, the
  top-level build with bounded alias analysis, elaborations first, and 33 more tests). The
  main configuration's top-level build and tests and its Yosys check in elab dominate.
- Coverage, formal and mutants run as make targets; only `formal` is in CI (`.ci/run`):
  coverage (about 36 minutes of CPU) and mutants (about 18 minutes at two jobs) would take CI
  past the half-hour aim on two cores.
- Whole-cache clean of a clean cache: 264 cycles for the 256 sets of a bank (0.970 sets per
  cycle with the 8-cycle start; one set per cycle once running), exactly the maintenance
  chapter's limit of sets + 8 cycles (`top_maint_whole`).
- Back-to-back atomics run at exactly the floor of one per four cycles (two lock entries),
  with no margin; an atomic can still be delayed while a same-set write takes every free
  pipeline slot (the same-set hazard retries at once for every kind of request).

Weaknesses found and left:

- In the main configuration, when the replay queue fills with writes waiting for data
  credits, reads stop behind them too (the replay admission rule; `bank_wdbfull` prints it).
- A line being cleaned by maintenance makes read hits to it wait for the writeback's
  response.
- Prefetch events with an 8-bit stored latency above 255 cycles give an early timely-request
  time; `PFE_PF_USELESS` is not sent when a prefetched line is invalidated by maintenance or an
  error (the maintenance chapter sends none); the prefetch benefit margin is 3.5 points on one
  seed.
- Power: the QREQn race test drops QREQn at three points of its window per policy, not at
  every cycle; reset during a quiesce and wake causes other than a demand read (a maintenance
  request, a prefetch flit) have no top-level test.
- Coverage: the largest uncovered logic is in the bank's hazard decisions (an unarmed
  exclusive write with the response buffer full, an illegal atomic or one whose own fetch got
  a memory error, a fill or scrub dropped, replays for a full response buffer), prefetch
  events for an atomic that hits a prefetched line, an atomic on a dirty line with an
  uncorrectable word, the error counter saturating, and Q_EXIT back to Q_STOPPED
  (`build/coverage/.../uncovered.txt` after `make coverage`).
- Formal: the proofs assume the neighbouring units' rules (demand reserve, release after
  fill, sequencer answers), which bound checkers assert at run time; FIFO data order and the
  plain round-robin arbiter have no proof of their own. The one equivalent mutant is proved
  with a SymbiYosys miter (`dv/mutants/equiv.sh`), not eqy or mcy, which cannot match its RAM
  read register.

Behaviour to know:

- Clock gating is on after reset (`cg_enable` = 1, 8 idle cycles); retention on long idle is
  off; the quiesce policy keeps dirty lines in retention unless `q_clean_first` is set.
- A dirty line with a poisoned word fails every atomic to it (SLVERR) until a write covers
  the word (atomics chapter).
- `qactive` is combinational from `s_arvalid`/`s_awvalid` (the Q-channel rule that QACTIVE
  shows a waiting request without a clock); constrain it at integration.
- The request crossbar takes each port's flits in order, so a port whose head flit waits for
  a bank's credit blocks its later flits to other banks.
- The prefetcher is on after reset (`PF_CTRL.PF_ENABLE` resets to 1).
