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
| bank queue depth / replay depth    | 8 / 20                 | 4 / 8                      |
| prefetch queue / prefetch buffer   | 8 / 16                 | 4 / 16                     |
| ports with a PC in AxUSER          | 0-3                    | 0                          |
| exclusive monitor entries per bank | 8                      | 2                          |
| delta table sets x ways            | 64 x 4                 | 16 x 2                     |
| coherent (ACE) ports               | 0-3                    | 0                          |
| snoop and grant entries per bank   | 4                      | 2                          |
| tracking reads per coherent port   | 4                      | 2                          |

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
make test-system     # the long seeds of the full-system random test (20,000 transactions a port)
make TEST_COV=1 test coverage  # tests on coverage-instrumented models, then the coverage report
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

CI (`.ci/run`) checks the tools (installing the Debian packages it needs) and runs `make elab`,
`make test`, `make lint`, `make formal` and `make coverage` together in one
`make -k -j$(nproc) --output-sync=target TEST_COV=1 elab test lint formal coverage` (the tests run
once, on coverage-instrumented models, and the coverage report reads those runs), then
`make mutants` on all cores; each prints its own summary, and CI fails if any of them fails.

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
  a data credit), per port and bank a two-entry queue of headers that takes a port's head
  flit without write data when its bank cannot send it, so the port's later flits to other
  banks go on (flits of one port to one bank keep their order), prefetches served only when no
  port requests that bank. Response crossbar:
  256 bits a cycle per bank to the ports.
- Banks (`rtl/bank/`, `rtl/data/`, `rtl/mshr/`, `rtl/victim/`, `rtl/atomic/`): four-stage
  tag pipeline carrying headers and buffer indices only; a write data buffer per bank (1R1W
  RAM, 16 entries main, 4 smallest) allocated at bank entry; hazard checks against MSHRs, the
  victim buffer, same-set passes, atomic line locks and the replay queue; partition-masked
  tree pseudo-LRU with its state in a 1R1W RAM read at T1 beside the tags and written at T4
  (updates in T2-T4 forwarded to a same-set read); one tag RAM per bank holding every way of a
  set, with parity and a reset
  sweep; data arrays with (72,64) SECDED, one-pass read-modify-write, corrected data returned
  and rewritten, a partial write to a clean line with an uncorrectable word re-fetches the
  line and merges; SLVERR and poison on uncorrectable words of dirty lines; MSHR file (two
  reserved for demand, four secondary targets, merge and fill slot RAMs, full-line write miss
  without a memory read, no-allocate reads, fill latency per line) released when the fill is
  written, fill responses overlapping the next fill; response and victim lines in one RAM,
  read one line ahead into an output queue of four half lines whose registered occupancy
  decides the next read (the response crossbar arbitrates on the queue's head registers); a
  read return carries only the halves of the line that the request's bytes touch, so
  single-beat read hits leave a bank at one a cycle; victim buffer probed by every lookup until
  its write response returns, except that reads of a line whose entry a maintenance clean
  wrote back (the line stays valid and clean) hit at once; a replay queue of at least the
  write data buffer entries plus four (20 in the main configuration), so writes waiting for
  data credits never stop reads.
- Atomics and exclusives unit in every bank (`rtl/atomic/`): AtomicStore and AtomicLoad (ADD,
  CLR, EOR, SET, SMAX, SMIN, UMAX, UMIN, both endiannesses, 1 to 8 bytes), AtomicSwap (1 to
  8 bytes) and AtomicCompare (2 to 32 bytes) executed at the home bank as read, compute,
  write under a line lock (two lock entries, so back-to-back atomics to different lines run
  at one per four cycles; an atomic enters the pipeline only when a lock entry is sure, and
  requests to a locked line wait for its release), atomics on misses and behind victims,
  illegal forms answered SLVERR without writing (R beats exactly when AWATOP[5] is set,
  reserved type-11 encodings included); exclusive monitor (`CFG.excl_entries` entries of {port, ID,
  64-byte granule}, oldest replaced first) with EXOKAY, one reservation per {port, ID} in the
  whole cache (an arm clears the pair's entry in the other banks one cycle later), disarmed by
  other masters' writes and by maintenance invalidates.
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
- Way lockdown and cache-as-RAM (`rtl/bank/gib_lock_check.sv`, `rtl/regs/gib_regs_lock.sv`,
  chapter `doc/lockdown.rst`, registers 0x300-0x350): a lock mask over the ways of every bank
  (ordinary allocation never takes a locked way); lockdown fill by partition or by address
  window, and a maintenance fetch-and-lock by range (`MAINT_CMD.OP` = 3); two cache-as-RAM
  windows in which a miss zero-fills an invalid locked way with no memory access and whose lines
  are never written back while the window is active; release keeping the lines as dirty or
  discarding them; an include-locked maintenance flag, way shutdown of a locked way refused, a
  clean-first quiesce denied while a window is active; no free locked way answers SLVERR with
  its own log and interrupt bit 7; an uncorrectable word in a window line answers SLVERR and is
  poisoned. Driver and boot sequence in `sw/gib_l2c_lock.[ch]`. Off after reset.
- Per-partition miss-bandwidth regulation (`rtl/mem/gib_mem_bwreg.sv`,
  `rtl/mshr/gib_mshr_issue.sv`, `rtl/regs/gib_regs_bwreg.sv`, chapter `doc/bwreg.rst`, registers
  0x400-0x4FF): per partition a maximum of lines per programmable accounting period and a
  minimum share issued first, hard and soft mode; the memory interface's AR issue skips a held
  partition and the MSHR file withdraws its misses, so other partitions go on; a regulated
  partition's waiting misses are capped per bank (beyond the cap they replay) and its
  prefetches are dropped first; an optional MSHR reserve for partitions below their minimum;
  counters of lines read, writebacks (charged to the evicting partition) and held-back cycles
  per partition, and interrupt bit 8 past a hold threshold. Off after reset, with the first
  release's behaviour.
- Virtual-address hints for cross-page prefetch (`rtl/prefetch/gib_pf_vah.sv`,
  `gib_pf_xlat.sv`, `rtl/regs/gib_regs_vahint.sv`, chapter `doc/vahint.rst`, registers
  0x380-0x3BF): a valid/ready hint channel at the top (`hint_valid`, `hint_ready`, `hint_op`,
  `hint_port`, `hint_vpage`, `hint_ppage`; insert, invalidate a page, invalidate a port; tie
  `hint_valid` low without a hint source) fills a hint table (32 entries main, 8 smallest, flops,
  round-robin replacement). With `VAH_CTRL.ENABLE` (off after reset) a PC context's deltas are
  measured in virtual line addresses, and a target beyond the trigger's 4 KiB page is translated
  through the neighbouring virtual page's hint; every translated target must lie in one of four
  DRAM windows; drops for no hint and outside the windows are counted. The stored fill latency
  is 10 bits, exact up to 1,023 cycles.
- Write-back batching coordinated with DRAM self-refresh, and eager write-back
  (`rtl/mem/gib_mem_sr.sv`, `rtl/victim/gib_victim_buffer.sv`, `rtl/bank/gib_bank_eager.sv`,
  `rtl/regs/gib_regs_wbatch.sv`, chapter `doc/wbatch.rst`, registers 0x3C0-0x3FC): top-level
  ports `mem_sr_allow` (output, a register: the cache has nothing outstanding and presents
  nothing until it lowers it) and `mem_sr_active` (input, tied to 0 for a controller without
  self-refresh); while the master is idle or DRAM is in self-refresh, dirty evictions wait in the
  victim buffer, still probed by lookups: a read of a held line is answered from the buffer
  (any victim entry's line, without waiting for its write response or waking DRAM); they drain
  back to back on a read miss or a write to a held line, at a programmable batch level, after a
  programmable hold time, or when forced
  (batching off, a maintenance writeback, a quiesce); while reads keep DRAM awake, idle pipeline
  slots clean the pseudo-LRU end of recently allocated sets at a programmable interval; a
  quiesce writes back every held victim first; counters of held victims, drains per trigger,
  eager cleans, cycles with a full buffer of held victims, cycles with allow high, and interrupt
  bit 9 when a wake waits past a limit. Off after reset (`WB_CTRL` = 0). Driver functions in
  `sw/`.
- Snoop filter keeping the cores' L1 data caches coherent (`rtl/bank/gib_snp_dir.sv`,
  `gib_snp_unit.sv`, `rtl/port/gib_port_snp.sv`, `gib_port_trk.sv`, `rtl/xbar/gib_snp_xbar.sv`,
  `rtl/regs/gib_regs_snoop.sv`, chapter `doc/snoop.rst`, registers 0x500-0x5FF): the coherent
  ports (0-3 main, 0 smallest) take the ACE subset a write-back L1 needs (ReadShared,
  ReadClean, ReadNotSharedDirty, ReadUnique, CleanUnique, MakeUnique, ReadOnce, ReadNoSnoop;
  WriteBack, WriteClean, Evict without W beats, WriteNoSnoop, WriteUnique, WriteLineUnique),
  with RRESP[3:2], RACK, WACK and the snoop channels AC, CR and CD (with CDPOISON) as flat
  top-level ports; other ports' reads and writes, exclusives and atomics included, are
  snooped on their behalf (ReadOnce, WriteUnique). Per bank an inclusive directory of holder
  bits, a unique bit and parity per way in its own 1R1W RAM read at T1 beside the tags (no
  stage added: read hits with the filter on take 10 cycles); snoops (ReadClean,
  CleanInvalid) only to the ports whose bits are set;
  dirty data returned over CD written into the line; snoop and grant entries that lock their
  line (other lines flow), a tracking read's grant held until its RACK; victim selection
  preferring lines no L1 holds and back-invalidation of held victims, of every line
  maintenance cleans or invalidates and of a held line before a refetch (an uncorrectable
  word in a clean line) drops it; a tag parity error in a held way reported as a loss of
  coherence for its set (`ERR_TAG_PARITY`); a stale WriteBack or Evict that a snoop overtook writes
  nothing; snoop timeout (trigger answered SLVERR), CRRESP.Error and CDPOISON logged with
  interrupt bit 10; counters of snoops sent, filtered requests, back-invalidations and dirty
  data; a separate snoop crossbar with its own queues. Off after reset (`SNP_CTRL.EN` = 0).
  Driver calls in `sw/`.
- Top level `gib_l2c_top` (`rtl/top/`) with flat ports in both configurations; no unit is tied
  off.
- Verification (`dv/`): unit testbenches of the common cells, the port, the crossbars, the
  memory interface, the bank, the prefetcher, the register block, the atomics unit, the
  maintenance engine and the power controller, each with its reference model; a top-level
  testbench with AXI master agents on every port, an AXI memory slave model, APB and
  Q-channel agents, a transaction-level reference model of the memory image, atomic and
  exclusive models, a scoreboard, covergroups, probes with cover counters for the races, and
  bound checkers on every AXI channel of the top; a full-system random test
  (`top_system_*`, `make test-system` for the long seeds) with every kind of traffic,
  APB reconfiguration, maintenance, quiesce under both policies, memory errors, ECC and tag
  errors injected through a backdoor, and reset under traffic, ending with a whole-cache clean
  whose memory image the model checks; a sweep of QREQn over every cycle of the QREQn race
  window under both policies; the tests of the three next-release features above (way
  lockdown model and memory refuse-all mode, an independent per-partition traffic monitor on
  the master channels, the hint table in the prefetcher's reference model); a DRAM
  self-refresh model in the memory slave (programmable idle time and exit latency, counts of
  entries, exits and residency, and a check that the cache presents nothing while self-refresh
  is allowed or active), a bursty workload (`dv/tests/cases/gib_wbatch_bursty.svh`) and the
  write-back batching tests; an L1 model per coherent port (a small write-back cache with the
  ACE states, random evictions, silent clean evictions and snoop response delays, error
  injection) with a coherence checker (golden image through the reference model, at most one
  unique holder and every held line marked in the directory, checked each cycle) and the
  snoop filter tests. Formal proofs
  (`make formal`) of the bank credits, the MSHR allocator, the prefetch buffer, the Q-channel
  state machine, the crossbar arbiter, the FIFO's data order and the round-robin arbiter, each
  property also run in Verilator (`fv_sim`); coverage (`make coverage`); deliberate-fault
  tables (`make mutants`).

## Measured results

Each figure is printed and checked by the test named, in the main configuration
(`datacenter_nvme`), run with `make test-one T=<name>` (or as part of `make test`); the figures
below are those printed in the CI run of this tree (`.ci/run` on a clean clone,
coverage-instrumented models; see Verification figures), in which every figure test named here
passed except `top_perf_vahint` and `top_perf_wbatch` (known failing):

| figure | target (requirements) | measured | test |
|---|---|---|---|
| read hit latency, AR handshake to first R beat, idle cache | at most 10 cycles | 10 cycles (worst over every port and bank) | `top_perf_hit_latency` |
| hit bandwidth, four ports, line reads over all banks | at least 85% of peak | 1.000 of peak on each port | `top_perf_hit_bw` |
| miss bandwidth on the master R channel, 150-cycle memory | at least 24 B/cycle | 25.45 B/cycle | `top_perf_miss_bw` |
| write throughput, four ports of full-line writes to resident lines | at least the 1.000 lines/cycle of the design before the write data buffer | 1.000 lines/cycle (W-channel peak) | `top_perf_wr_bw` |
| prefetch benefit on the project's four-core kernel (`dv/tests/cases/`) | demand misses down at least 40%, accuracy at least 70% | 42.7% fewer demand misses at 99.3% accuracy (prefetcher on its gated clock); two more seeds of the kernel 43.1% at 99.0% and 42.5% at 99.1% | `top_perf_prefetch`, `top_perf_prefetch_k1`, `top_perf_prefetch_k2` |
| read hit latency of every burst shape (WRAP from every beat, INCR from every beat), idle cache, every port and bank | at most 10 cycles | 10 cycles (smallest configuration also 10) | `top_wbpwr_hit_wrap`, `top_wbpwr_hit_wrap_client` |
| read hit latency with clock gating on and the bank's gate closed before each AR | at most 10 cycles | 10 cycles | `top_perf_hit_latency_gated` |
| bank clock gated after the last activity, default setting (every bank and the prefetcher) | at most 16 cycles | 9 cycles | `top_perf_clock_gate` |
| QREQn low to QACCEPTn low, clean idle cache (both quiesce policies) | at most 64 cycles | 8 cycles | `top_perf_qaccept` |
| back-to-back atomics to different lines of one bank, per cycle in which an atomic waits at the bank | at least 1 per 4 cycles | 0.2500 (1,440 atomics; smallest configuration also 0.2500) | `top_perf_atomic` |
| whole-cache clean of a clean cache (maintenance chapter: sets + 8 cycles per bank) | at least one set per cycle per bank | 264 cycles for 256 sets (0.970 sets/cycle, on the chapter's limit) | `top_maint_whole` |
| whole-cache clean of a dirty cache | limited by the master write bandwidth | 31.95 B/cycle, 0.998 of the 32 B/cycle W peak | `top_maint_whole` |
| regulation, hard cap of one partition over 25 periods | within 5% of its setting | 30.04 lines per 500-cycle period against 30 (smallest configuration 24.00 against 24) | `top_bw_cap`, `top_bw_cap_client` |
| regulation, setting changed under traffic | within 5% of its setting | 32.00 lines per period against 32 | `top_bw_change` |
| regulation, minimum share against a greedy partition | at least its minimum | 37.24 lines per period against a minimum of 36 | `top_bw_min` |
| single-beat read hits to one bank from four ports | one a cycle, as before the response path redesign (the test's floor 0.95) | 1.000 lines a cycle (smallest configuration also 1.000) | `top_perf_hit_narrow`, `top_perf_hit_narrow_client` |
| read of a line that a maintenance clean is writing back, write response held 800 cycles | at most the read hit latency, 10 cycles | 10 cycles (smallest configuration also 10) | `top_maint_clean_read`, `top_maint_clean_read_client` |
| self-refresh exits on the bursty workload, batching on against off (write-back batching chapter) | at most half, residency up | 40 with batching off, 6 on (0.150); residency 97,550 to 105,544 cycles; smallest configuration 61 to 23 | `top_perf_wbatch` (known failing on its stricter victim-buffer check, see Known issues) |
| read of a held victim's line, DRAM in self-refresh (write-back batching chapter) | at most the read-hit target plus two, 12 cycles, no DRAM exit | 12 cycles (smallest configuration also 12) | `top_wbatch_serve`, `top_wbatch_serve_client` |
| read hit latency with the snoop filter on, ReadShared, ReadOnce and a DMA read (snoop filter chapter) | at most 10 cycles | 10 cycles (smallest configuration also 10) | `top_snoop_hit_latency`, `top_snoop_hit_latency_client` |
| snoops per non-coherent (DMA) write and share of shareable writes that needed no snoop, random coherent traffic (snoop filter chapter; printed, no target) | reported | 0.65 snoops a write, 63.3% without a snoop (smallest configuration 0.16, 83.6%) | `top_snoop_random`, `top_snoop_random_client` |
| cross-page prefetch with hints against the page-limited prefetcher | at least 25% fewer demand misses, accuracy at least 70% (hint chapter) | 4.6% at 100% (four-core strides, missed); 31.4% at 100% (wide strides) | `top_perf_vahint`, `top_perf_vahint_wide` |

Synthesis (ASAP7, clock 2 ns, timed before placement without wire parasitics):

- Smallest configuration, whole block (`make synth CONFIG=dramless_client`, units and the
  bank's parts kept as blocks; the RTL of the previous release's final tree, before this
  tree's response path fix, crossbar queues, bank fix and write-back batching, which are not
  synthesized): 458,666 cells, 76,023 flops, 56 RAM macros (18 fakeram7_64x256, 8
  fakeram7_128x64, 28 fakeregfile_32x46, 2 fakeregfile_64x64; per bank: data 3 per way, tag 1,
  pseudo-LRU 1, response 12; prefetch history rings 4), area 96,173 um2. Per unit: bank
  124,346 and 124,515 cells (18,711 flops, 26 macros each); port 43,219 and 42,750; prefetcher
  66,531; memory interface 27,334; register block 21,515; request crossbar 5,159; response
  crossbar 769; top glue 2,505. The bank's parts (bank 0): MSHR file 33,372 cells, atomics and
  exclusives 15,467, data array and SECDED 11,509, data stages 6,863, tag pipeline with tag
  and LRU arrays 10,273, victim buffer 2,227, response buffers 11,245, and 33,390 in the
  bank's own logic. Timing before placement: worst setup slack +18.5 ps at the slow corner
  (bank 0, `u_tag_pipe/t4_req` to `u_replay_q.st_q`, 42 logic levels), fast corner +538.9
  ps; hold +47.9 ps at the slow corner, -1.9 ps at the fast corner on 74 register-file macro
  data inputs before clock-tree synthesis. The response path from a bank's output queue into
  a port's reorder buffer no longer appears among the worst paths.
- Main configuration, whole block (`make synth`, the tree of the previous release, before the
  response path redesign and the pseudo-LRU RAM; 104 minutes with technology mapping in three
  parallel jobs; a run on the new response path and LRU finished generic synthesis in about 55
  minutes and was stopped in technology mapping, so no new figure): 982,590 cells, 136,044
  flops, 524 RAM macros (136
  fakeram7_256x256, 136 fakeram7_256x32, 219 fakeregfile_32x46, 29 fakeregfile_64x64, 4
  fakeregfile_128x64), area 577,096 um2. Per unit: bank 157,911 to 159,060 cells (21,396
  flops, 117 macros) each of four; port 37,638 to 38,562 each of six; prefetcher 64,490;
  request crossbar 18,956; register block 16,230; memory interface 10,721; response crossbar
  5,162; top glue 2,965. Timing: worst setup slack -631.2 ps at the slow corner (36,074
  failing endpoints over both corners; the ten worst from the bank response buffer's read
  pointer `u_rsp.frp_q` through the response crossbar into a port's reorder buffer), hold
  +47.9 ps; fast corner setup +422.4 ps (input-to-ready paths), hold -1.9 ps on register-file
  macro inputs before clock-tree synthesis.
- Main configuration on this release's trees (`make synth`): one run was killed by the
  machine's memory limit in technology mapping (about 7 GB, beside a layout), after generic
  synthesis; not run on this tree; no figure.
- The bank of the smallest configuration on this tree, on its own (`make synth-unit
  UNIT=bank CONFIG=dramless_client SYN_KEEP=children SYN_KEEP_SKIP="u_in u_wdb"`, its blocks
  kept): 142,320 cells, 20,689 flops, 27 macros; 35,003 cells in no part of
  `SYN_BANK_PARTS` (the bank's own logic 17,894 with the input queues and the write data
  buffer, the replay queue 8,708, the snoop unit 6,588, the maintenance step unit 1,472, the
  eager clean 341). Setup -783.5 ps at the slow corner before placement (3,845 failing
  endpoints over both corners), +356.0 ps at the fast one; hold +2.7 / -8.4 ps before hold
  repair. The bank's inputs have no register here (the worst paths start at the input
  `pwr.retain`, which in the top comes from a register of the power controller, and run
  through the way liveness into the tag pipeline's T4 logic), and the tag pipeline's T4
  outputs reach the event outputs' dirty count without one (the worst endpoints,
  `dirty_cnt_q`; per part at the slow corner: event outputs -783.5, tag pipeline -703.1,
  atomics unit -677.2, replay queue -591.8, data stages -488.9 ps; Targets). The same run on
  the tree before the refetch-lock wait: 143,568 cells, -692.3 / +394.1 ps, the same failing
  endpoints (-613.2 ps into `dirty_cnt_q`); before the recount repair: 143,275 cells,
  -856.7 ps.
- Units on their own on this tree (`make synth-unit`, run as the first step of
  `make pnr-unit`, smallest configuration; cells, setup WC / BC before placement): port
  47,754, +29.2 / +433.4 ps (worst `s_arlen` to `s_arready`); register block 24,587,
  +1,004.0 / +1,223.2 ps; memory interface 27,898, +446.0 / +625.7 ps; tag pipeline 14,709,
  -901.0 / -25.8 ps (Targets); response buffers 14,464, +383.5 /
  +604.5 ps; atomics unit 15,902, +422.8 / +628.2 ps; victim buffer 2,348, +578.0 / +692.2
  ps; snoop crossbar 4,022, +1,060.4 / +1,238.2 ps; data stages 7,245, +407.8 / +608.2 ps.
- Gate-level (`make gls GLS_STAGE=synth`, Icarus, the smallest configuration's synthesized
  netlist above started from X): passes; reset leaves every control output known and the
  directed write/read sequence on port 0 matches.

Layout (`make pnr-unit UNIT=<unit>`, smallest configuration, stock OpenROAD flow, timed after
routing with extracted parasitics at both corners). Constraints (`syn/gib_l2c.sdc`): input and
output delays of 30% of the period as the maximum and, as the minimum, a hold budget between
units (inputs 30 ps, the fastest flop's clock-to-Q; outputs held 50 ps; 20 ps left for the skew
between units' clocks), counted from the clock at a register of the unit, so that a path
between two units laid out apart is hold-checked in two halves that compose; the prefetcher's
`clk_hint` a clock of its own with `clk`'s waveform; the power controller's gated clock outputs
generated clocks; the clk/pclk crossings false paths only into the synchronizers' first flops,
and each APB handshake data word bounded to one destination period
(`set_max_delay -ignore_clock_latency`, reason in the file). The timing report
(`syn/sta_corners.tcl`, `syn/summary.sh`) fails on any unclocked register pin, unconstrained
endpoint, pin with several clocks, generated clock without a source or combinational loop, and
on a missing or unparsed report line. `make pnr-units` lays out every unit of the top, the
maintenance engine (`maint_engine`) and the power and quiesce controller (`pwr_ctrl`) included,
and stops before any layout if an instance of the top is in no unit.

Rows of "this tree" are of this tree's RTL and constraints: each unit was laid out from a
copy of main whose sources of that unit (its folder, the common cells, the package and the
interfaces) are identical to this tree's (checked with `git diff`; the response crossbar's
differ in comments only). The request crossbar's row is the previous release's, timed with
the previous constraints (minimum port delays equal to the maximum, no check for unclocked
registers); the rows not laid out give the previous release's synthesis:

| unit | tree | cells | result | setup WC / BC | hold WC / BC |
|---|---|---|---|---|---|
| power and quiesce controller (`pwr_ctrl`, die sized for its 2,888 pins) | this tree | 626 | routed, 0 router violations, 0 antenna violations, checks 0 | +651.8 / +732.7 ps | +58.9 / +7.8 ps |
| maintenance engine (`maint_engine`) | this tree | 2,022 | routed, 0 router violations, 0 antenna violations, checks 0 | +552.9 / +678.4 ps | +45.9 / +19.3 ps |
| response crossbar (`rsp_xbar`) | this tree | 1,074 | routed, 0 router violations, 0 antenna violations, checks 0 | +392.3 / +597.3 ps | +48.3 / +14.5 ps |
| victim buffer (`victim_buffer`, a part of the bank) | this tree | 2,348 | routed, 0 router violations, 0 antenna violations, checks 0 | +535.4 / +672.3 ps | +42.4 / +8.5 ps |
| atomics and exclusives unit (`atomic_unit`, a part of the bank) | this tree | 15,902 | routed, 0 router violations, 0 antenna violations, checks 0 | +383.1 / +611.9 ps | +39.7 / +8.2 ps |
| memory interface with the regulator and self-refresh control (`mem_if`) | this tree | 27,898 | routed, 0 router violations, 0 antenna violations, checks 0 | +451.1 / +629.6 ps | +45.3 / +6.1 ps |
| response buffers (`bank_rsp`, a part of the bank) | this tree | 14,464 | routed, 0 router violations, 0 antenna violations, checks 0 | +484.6 / +648.0 ps | +49.0 / +7.1 ps |
| data stages D1 and D2 (`bank_post`, a part of the bank, die sized for its 4,951 pins) | this tree | 7,245 | routed, 0 router violations, 0 antenna violations, checks 0 | +388.0 / +601.5 ps | +21.5 / +1.2 ps |
| snoop crossbar (`snp_xbar`) | this tree | 4,022 | routed, 0 router violations, 0 antenna violations, checks 0 | +867.5 / +1,138.9 ps | +51.3 / +18.0 ps |
| event outputs with the dirty-line count (`bank_evt`, a part of the bank) | this tree | 6,997 | routed, 0 router violations, 0 antenna violations, checks 0 | +749.5 / +1,092.9 ps | +45.4 / +19.7 ps |
| request crossbar (`req_xbar`, die sized for its 3,029 pins) | previous release | 5,159 | routed, 0 router violations (this tree's two runs were stopped in detailed routing, the first to leave memory to CI, the second for lack of time) | +303.0 / +558.7 ps | +107.1 / +53.1 ps |
| data array and SECDED (`data_array`, a part of the bank) | this tree | 11,753 | not routed, two attempts: at the configuration's 45% utilization, detailed placement of 8 buffers added by global routing's repair failed (DPL-0036, the cells between the 12 RAM macros); at 30% (a local setting, not kept), clock-tree synthesis's hold repair reached its buffer limit (RSZ-0060, -84.4 ps at a RAM macro's write data input after 3,817 buffers) | after synthesis +667.0 / +736.2 ps | after synthesis +31.2 / -6.4 ps (before hold repair) |
| register block (`regs`, clk and pclk) | this tree | 24,587 | not routed: detailed routing killed twice by the machine's memory limit (7.9 GB peak, beside the other runs and CI); after global routing (estimated parasitics) setup +539.3 ps, 0 setup and 0 hold violations | after synthesis +1,004.0 / +1,223.2 ps | after synthesis +32.3 / -6.8 ps (before hold repair) |
| slave port (`port`) | this tree | 47,754 | not routed: detailed routing killed twice by the machine's memory limit (11.3 GB peak beside other runs); after global routing (estimated parasitics) setup +13.0 ps, 0 setup and 0 hold violations | after synthesis +29.2 / +433.4 ps | after synthesis +38.3 / -6.5 ps (before hold repair) |
| tag pipeline with tag and LRU arrays, snoop directory and snoop unit (`tag_pipe`, a part of the bank) | this tree | 14,709 | synthesized only, FAIL on setup at both corners (not laid out: it cannot pass) | after synthesis -901.0 / -25.8 ps | after synthesis -2.3 / -11.3 ps (before hold repair) |
| MSHR file (`mshr_file`, a part of the bank) | not laid out on this release's trees | 33,372 (previous release's synthesis) | not laid out | | |

Not laid out on this tree: the MSHR file (33,372 cells in the previous release's synthesis;
its RTL is unchanged by this release's repairs, only the constraints are new), the prefetcher
(66,589 cells; its synthesis on these constraints: every hint-table flop clocked by `clk_hint`
and constrained, setup +257.8 / +589.0 ps, hold -2.8 / -11.0 ps before hold repair; its layout
needs about 18 GB, more than the machine leaves beside the other runs) and the rest of the
bank's own logic, which belongs to no part (Targets). The port's detailed routing was killed
twice by the machine's memory limit (11.3 GB peak beside three other runs, at 20% and 40% of
its first pass); after global routing its setup slack was +13.0 ps with estimated parasitics,
so its ARREADY path (`s_arlen` to `s_arready`, +29.2 ps after synthesis, through the ACE
decode and the tracking read acceptance) is likely to fail after routing. The tag pipeline was
synthesized only: it fails setup (-901.0 ps at the slow corner, -25.8 ps at the fast one, 724
failing endpoints; worst from the live configuration input `regs[1076]` through the T4
decisions to the outputs `dirty_inc`, `d1_op`, `mx_dis_en` and `mx_keep_own`), so its layout
cannot pass. A second
attempt at its timing, moving the D1 register into the tag pipeline and giving T4 registered
copies of the way state, the step pass kind and the MSHR valid vector (no cycle changed, every
test's figures identical), made it worse (-910.8 ps after synthesis, 675 failing endpoints
against 713) and was not taken (Targets). OpenROAD repairs hold before routing only (15 ps
margin); the fast-corner hold margins of the routed runs above are 1.2 to 19.3 ps (the data
stages 1.2 ps).

Verification figures (`.ci/run` on a clean clone with an empty HOME, on this machine's 8
cores):

- The run of this tree (tree bf3e831; after it only comments of two RTL files, with no logic
  change, this README and two test classes changed: the poison and probe refetch tests' read
  waits call the refetch base's bounded wait, and those six tests were rerun and pass): `make elab` 2 of 2, `make lint` 92 of 92, `make formal`
  7 of 7 (bank credits, MSHR allocator, prefetch buffer, Q-channel states, weighted crossbar
  arbiter, FIFO data order, round-robin arbiter); `make test` (coverage-instrumented models)
  602 passed, 0 failed, 8 known failing; `make coverage`: lines 98.9%, branches 98.3% of
  `rtl/` (every exclusion reasoned in `dv/coverage/exclusions.txt`), test-plan cover points
  55 of 55; `make mutants` 46 killed, 2 proved equivalent (SymbiYosys miters,
  `dv/mutants/equiv.sh`), 1 waived with its reason, none survived (49 deliberate one-line
  faults, `dv/mutants/rtl.tsv` 30 over the units with 15 in control logic and
  `dv/mutants/cells.tsv` 19 in the common cells, each applied to a copy only). CI passed in
  1,229 s for elab, test, lint, formal and coverage plus 592 s for the mutants, 30.4 minutes
  on 8 cores (not measured on 2 cores). After the run the two changed comments were checked
  with the format check and the line-length check only.
- Verilator counts statements in procedural blocks and `?:` arms only, not continuous
  assignments; toggle coverage is not measured.
- CI time of that run: 30.4 minutes from start to end on 8 cores (real 30 min 22 s; 200 CPU
  minutes of user time), with nothing else running: just over the half-hour aim on 8 cores.
  It was not measured on two cores.

## Known issues

Tests listed in `dv/tests/known_failing.txt` (they run in `make test` and are reported apart):

- `top_perf_wbatch`, `top_perf_wbatch_client`: the write-back batching chapter's figures are
  met (self-refresh exits 40 with batching off and 6 on in the main configuration, 61 and 23
  in the smallest; residency up in both), but the test's own stricter check fails: held
  victims still occupy victim buffer entries while DRAM leaves self-refresh (150 cycles), so a
  burst's misses whose dirty victims find the buffer full replay more often (main 6 with
  batching off, 19 on); serving reads of held victims from the buffer frees no entry; fills
  never wait (R ready never low). In the smallest configuration the reset batch level equals
  the two victim entries, so the level trigger fires only with a full buffer, and the test
  holds `WB_FULL_CYCLES` to 0 there too (37), which the chapter sets for the main
  configuration only.
- `top_perf_vahint`, `top_perf_vahint_client`, `top_perf_vahint_wide_client`: the cross-page
  prefetch target of the hint chapter (at least a quarter fewer demand misses than the
  page-limited prefetcher, accuracy at least 70%) is missed after two attempts (a 48-entry
  hint table; the fill-latency field widened to 10 bits): 4.6% fewer with the four-core
  kernel's strides, at 100% accuracy; 5.2% and 14.9% in the smallest configuration. With wide
  strides the main configuration meets it (`top_perf_vahint_wide`: 31.4% fewer at 100%).
  Every prefetch agrees with the reference model. The limit is the trainer: about 56% of the
  work events are dropped at its input, so the page-limited run already misses mostly inside
  pages; in the smallest configuration the banks drop most prefetches (2 of 4 MSHRs kept for
  demand) and the 8-entry hint table is replaced 56 times in 64 inserts.

Found by reasoning on the dirty-line count and on the refetch locks:

- A refetch that invalidates a way whose tag fails parity can count that entry's untrusted
  dirty bit as a dirty line leaving, so the dirty-line count can go low; the same pass
  raises the parity event, which makes the count suspect in that cycle, so `clean` stays low
  until a recount (not visible at the ports; no test). A refetch that invalidates its own
  dirty way and then evicts another dirty victim counts one line leaving for the two, so the
  count stays high and a clean bank reads not clean until a sweep recounts.
- A refetch that replays after a stale tag read, still holding its way, locks its line from
  its replay entry but not its set until its next pass: a lookup of another line of the set
  in that window may choose the refetch's line as a victim, and a partial write's refetch
  has set that line's dirty bit at its own T4, so the line would be written back with its
  uncorrectable word poisoned over memory's good data (bank chapter, Limitations; no test).
- A read's refetch whose line a later partial write's own T4 made dirty (the write then met
  the same uncorrectable word and is a refetch too) invalidates nothing (a refetch takes a
  dirty way only if it carries write data); if it is turned away it comes back as a new
  request and, reaching the line before the write's refetch has invalidated it, is answered
  SLVERR for a word memory holds good (bank chapter, Limitations; found by review, no test).
- A refetch that meets a lock while an L1 may hold its line keeps its way (written back
  clean) without a snoop and is marked as having caused one (`rqw_snp`), which the snoop
  filter's filtered-lookup count and the next pass's dirty-way rule read (no test).

Known issues of the snoop filter and the exclusive monitor, found by reasoning (bank chapter
and snoop filter chapter, Bank implementation):

- A maintenance pass that waits for a back-invalidation retries through T1 (no wait
  condition), and a snoop timeout during maintenance is only logged; a second snoop error
  event of one kind while one is pending in a bank is lost (counted once).
- A partial WriteBack or WriteClean (fewer than 64 strobes) from the unique holder that hits
  a clean line with an uncorrectable word loses its data: its pass has already cleared the
  directory entry when D2 sends it back as a refetch, so the refetch finds no unique holder
  and is answered OKAY with nothing written. The L1 model writes back whole lines, which
  never refetch; the tests' ACE requester sends a partial one (a data loss;
  `top_refetch_partial_wb`, `top_refetch_partial_wb_client`).
- A non-shareable exclusive write that is refetched still counts as armed at its later pass,
  even when the refetch's back-invalidation brought another L1's dirty data into the line
  (which disarms the line's monitor entries): the exclusive write can then succeed over data
  it did not read (`top_refetch_excl_armed`).

Fixed in this release and found by its tests:

- Dirty-line count and cache-as-RAM windows: a whole-bank sweep recounts the dirty lines only
  if no window was active while it ran (bank chapter, Events, status and power). A
  whole-cache clean with a window active leaves the dirty window lines counted, so
  `PWR_STATUS.CLEAN` of their banks reads 0 and a clean-first quiesce after the window's
  release writes them to memory before QACCEPTn falls (`top_lock_clean_recount`,
  `top_lock_maint_clean`, `top_recount_parity`, `top_recount_release`, `top_dirty_win_mid`,
  each with its `_client` twin; before the repair the banks read clean and the quiesce
  accepted with every window line not in memory). A clean-first quiesce whose clean left
  window lines dirty (a window enabled during the clean, released before the sequencer's
  request-hold state) is denied instead of accepted (`top_dirty_qclean_win`, `_client`).
  The bank's checker asserts that `clean` is never high while its tags hold a dirty line
  (`gib_bank_dirty_chk`, `a_clean_no_dirty`).
- Snoop filter: a lookup that meets a directory entry with bad parity and takes a snoop entry
  on its account (a DMA write, a ReadUnique) now reports the parity error (kind 3); it used
  to replay silently while its update pass rewrote the entry (`top_snoop_dir_parity`).
- A clean-first quiesce's clean that takes an L1's dirty data after a tag parity error now
  recounts, so the bank is clean in Q_STOPPED (`top_system_coh_s1_client`).
- Refetch (a clean line with an uncorrectable word) and the snoop filter: a refetch of a way
  that an L1 may hold back-invalidates the holders first and keeps the way valid until the
  update pass, and is then served from an L1's dirty data if one was passed; a tracking read
  hit that becomes a refetch withdraws its grant, so it no longer waits for its own grant and
  hangs (`top_refetch_track_ue`, `top_refetch_held_shared`, `top_refetch_held_two`,
  `top_refetch_held_unique`; before the repair the read hung, L1 copies went stale and an
  L1's dirty data was lost).
- Tag parity errors: a tag parity error that invalidates a way disarms every exclusive
  monitor entry of a line in its set (the lost line's address is unknown), and an exclusive
  write whose own lookup meets the error fails (`top_excl_tag_parity`).
- RACK: a tracking read answered with an error holds an error read entry until its RACK, and
  a RACK frees such an entry of its line and port before a grant, so the RACK of an
  error-answered read no longer frees another read's grant of the same line
  (`top_track_rack_err`).

- Coherence of L1 copies: a tracking read of a line in the victim buffer waits for the
  entry's write response instead of being answered from it without a grant; a tracking read
  whose fill fails is answered with the fill's error on every beat (no grant, nothing
  installed) instead of fetching again; a tracking read of a cache-as-RAM window line
  zero-fills and is then answered under a grant; exclusive reads and writes of ports without
  an L1 are snooped as ReadOnce and WriteUnique; an update pass that writes an L1's dirty data
  disarms the exclusive monitor's entries of the line (`top_track_vb`, `top_track_err`,
  `top_track_car`, `top_excl_coh_write`, `top_excl_coh_read`, `top_excl_l1_store_dirty`,
  `_upgrade`, `_wb`, `_clean`, each with its `_client` twin).
- Exclusive monitor: a maintenance invalidate disarms every entry of each line it makes
  invalid (by range, set and way, whole cache), and one {port, ID} holds one reservation in
  the whole cache: an arm in one bank clears the pair's entry in the others, waking a gated
  bank for it (`top_excl_maint_inval`, `top_excl_id_banks`).
- RACK: an AXI5 atomic on a coherent port takes no room in the RACK completion queue, so a
  port no longer stops after six atomics (`top_excl_atomic_rack`).
- Write-back batching: a maintenance clean or clean-invalidate (every scope, and the
  clean-first quiesce's) drains the held victims and reports DONE only after the write
  responses of the writebacks it waits for (`top_wbpwr_clean_held`, `_clean_inval_held`,
  `_range_clean_held`, `_range_inval_held`).
- Read hit latency: a WRAP burst that starts in the upper half of the line now has its first
  beat in cycle 10, not 11: the bank returns the half of the first beat first
  (`top_wbpwr_hit_wrap`, every port, bank and start beat).
- Write-back batching: a maintenance writeback queued while the batch holds (a way shutdown's)
  is not counted as held: `WB_HELD`, `WB_STATUS.HELD` and the drain
  counters count holdable victims only, and `mem_sr_allow` falls in the cycle its Forced
  trigger leaves `HOLD` (`top_wbatch_held_shutdown`, `top_wbatch_held_shutdown_mix`).
- Clock gating: an offered eager write-back pass is a wake cause of its bank's gate, so the
  gate no longer closes on a bank that is starting a pass (`top_wbpwr_eager_gate`,
  `top_wbpwr_eager_gate_reset`).
- A pass that replayed or was dropped at T4 but invalidated ways (a refetch, a tag parity
  error) cleared its same-set mark in D1 and D2, so a younger same-set request with a tag read
  from before the invalidation rewrote the entry valid and dirty from its old copy: a line
  became dirty with an uncorrectable word unpoisoned, and two beats of a FIXED write were
  performed in reverse order (`top_system_s2_client`, plain build; the coverage build's other
  random initial state hid it). Now such a pass keeps the mark through D2, and a refetch that
  goes ahead at T4 no longer joins behind the younger requests of its line.
- After a tag parity error a bank's dirty-line count was suspect and its clean status stayed
  low until reset, and the power sequencer repeated the whole-cache clean while a bank was not
  clean, so every later clean-first quiesce hung (`top_qch_clean_cases_c4`, `top_system_s1`).
  Now a whole-bank sweep that leaves no dirty line recounts (bank chapter, Events, status
  and power), and a clean-first quiesce runs its clean at most once.
- The response path redesign had halved single-beat read hits (both halves of every line were
  offered): a read return now carries only the halves its request touches
  (`top_perf_hit_narrow`: 1.000 lines a cycle, was 0.499; `top_apb_config` passes again).
- The three performance weaknesses of the previous list: reads no longer stop behind writes
  waiting for data credits in the replay queue (`bank_wdbfull`: 8 of 8 reads answered, was
  0), reads of a line being cleaned hit (`top_maint_clean_read_client`), and a port's flits to
  other banks pass a read waiting for a blocked bank (`req_xbar_hol`: 198 in 200 cycles, was
  0).
- `top_atomic_dirty_ue` (main configuration): the test drew its flip mask's second bit twice,
  so the flip landed in two words as two correctable errors; the test now draws each bit once.
- A write sent back as a refetch (a partial write into a clean line with an uncorrectable
  word) that had to replay at T4 joined its line's tail behind younger requests that its set
  lock had turned away, so a younger write could be performed first (a data corruption found
  by reasoning): `bank_rforder` reproduced it (the read returned the first write's data).
  Now such a refetch's replay entry locks its line until it goes ahead, and a replay entry's
  source is rewritten on every replay (bank chapter).
- `top_bw_counters_client`: the test required each accounting period's first line of a
  saturated partition within 8 cycles of the period start; the memory interface holds every
  read while writes drain past the victim buffer's high-water mark, so with no read at all on
  the AR channel since the period start the first line may come later. The test now accepts a
  late first line only in that case; every other check is unchanged.

Release 1.0 is not declared: the release checks below are not all passed, and two
blocking issues above are open (the partial WriteBack's lost data and the refetched
exclusive write that counts as armed).

Targets and sign-off not met or not measured:

- Cell budget (architecture, Storage: at most 200,000 cells for the smallest configuration
  and 60,000 for a unit laid out on its own): missed. The previous release's two attempts
  reached 233,580 (best) and 251,732; the storage rule of this release takes the smallest
  configuration to 458,666 cells (Synthesis). Every part of the bank is under 60,000 (the
  largest, the MSHR file, 33,372), but 35,003 cells of the bank's own logic on this tree
  (write data buffer, replay queue, input queues, snoop unit, maintenance step unit; the
  event outputs are a part since this tree) belong to no part, so the bank is laid out whole; the
  prefetcher is 66,531 cells, 6,531 over, its delta table holding 4,554 of its 10,770 flops.
- `make pnr` is not complete. On this tree and its constraints (Layout) the power and quiesce
  controller, the maintenance engine, the response and snoop crossbars, the memory interface,
  the victim buffer, the atomics unit, the response buffers, the data stages and the event
  outputs route clean with no negative slack at either corner. Missed after two attempts: the
  port and the register block (detailed routing killed twice each by the machine's memory
  limit beside the other runs; no negative slack after global routing), the data array (on
  this tree, detailed placement after global routing failed, then, with more room between
  its RAM macros, clock-tree synthesis's hold repair reached its buffer limit; Layout), the
  tag pipeline (fails setup after synthesis; below) and the prefetcher (not laid out: about
  18 GB); not laid out on this tree: the MSHR file, the request crossbar (its runs on this
  tree were stopped in detailed routing) and the rest of the bank's own logic, which belongs
  to no part (35,003 cells on this tree). The event outputs meet timing on their own, at the
  constraints' port delays, but in the bank the tag pipeline's T4 outputs reach their
  dirty-line count without a register (-783.5 ps after the bank's synthesis; below).
  `make gls` passes on the
  synthesized netlist of the smallest configuration (`GLS_STAGE=synth`, the previous
  release's tree), not on a routed one.
- Main configuration timing (`make synth`): not measured on this tree (the machine's memory
  went to the unit layouts). Two attempts on earlier trees: one
  run was stopped in technology mapping, the other killed by the machine's memory limit in
  technology mapping beside a layout; the best figure is the previous
  release's -631.2 ps, whose path (the response buffer) is redesigned since. The smallest
  configuration meets setup before placement, by +18.5 ps on a 42-level path from the tag
  pipeline's T4 register through the atomics lock compare and the MSHR decision into the
  replay queue, which is likely to fail with wire delays. Fast-corner hold -1.9 ps on
  register-file macro inputs before clock-tree synthesis (repaired in layout on routed units).
- The bank's parts do not have flops on all their ports (architecture, section 5): the tag
  pipeline's T4 decisions depend combinationally on the live configuration (partition way
  masks, way enables, locked ways, snoop enables), the MSHR lookup, the victim buffer's CAM,
  the atomics and snoop unit's locked ways and the replay lookup, and its T4 outputs (dirty
  count, exclusive monitor, snoop allocation, D1 operation) leave it without a register. So
  the tag pipeline misses setup: -901.0 ps at the slow corner and -25.8 ps at the fast one
  after synthesis on this tree (`make synth-unit UNIT=tag_pipe`; previous release's layout
  -283.7 ps). Two attempts: the previous release's layout, and on this tree a boundary
  rework with no cycle change (the D1 register moved into the tag pipeline; T4 given
  registered copies of the way state, the step pass kind and the MSHR valid vector), which
  made the worst slack -910.8 ps against -688.4 ps on its own base (675 failing endpoints
  against 713) and was not taken. What a repair needs: the live configuration registered
  (its registers then take effect a cycle later than the registers chapter states), T4
  split (the allowed-way mask and victim select in T3 with T4's effects forwarded), the
  lookups keyed by the T4 set or line moved to T3 with exact forwarding (next-state ports
  on the atomics unit, snoop unit, replay queue, victim buffer and MSHR issue), and the
  consumers' registers moved into the tag pipeline; the data RAM's read address cannot be
  registered without a cycle of read hit latency.
- The response crossbar's ready to a bank is the grant of registered requests (one arbiter
  deep), not a register or a credit as the architecture's section 4 asks for a valid/ready
  pair across a crossbar: either costs a cycle and the read hit latency is at its 10-cycle
  limit (crossbar chapter, Decision); no path runs from one unit's state through the crossbar
  into another unit's RAM pins.
- CI time: 30.4 minutes on 8 cores (Verification figures), just over the half-hour aim;
  not measured on two cores, where it is likely to be well over it (the run uses about 200
  CPU minutes of user time).
- Whole-cache clean of a clean cache: 264 cycles for the 256 sets of a bank, exactly the
  maintenance chapter's limit of sets + 8 cycles (`top_maint_whole`); back-to-back atomics
  run at exactly the floor of one per four cycles, with no margin.
- Long seeds of the full-system test (`make test-system`, 20,000 transactions a port): seeds
  13 to 16 of both configurations (`top_system_l13` to `top_system_l16` and their `_client`
  twins, 85 s to 184 s each) pass on the tree with the refetch line lock before the snoop
  filter was merged, seeds 11 and 12 on the previous tree. On this tree's RTL, before the
  last change to the refetch race test's setup code and this README, `make test-system`
  (`-j7`, 8 cores) ran all 20 long seeds (plain and coherent variants): all 20 pass,
  `top_system_l14_client` among them (194 s), which hung before the refetch-lock wait; 94 s
  to 349 s each.
  The coherent variant of the full-system test (`top_system_coh_s1` to `_s4` and their
  `_client` twins, L1 models on the coherent ports) injects two-bit data errors into clean
  lines of the L1s' sets too (refetches of held lines and their back-invalidations), and
  leaves out tag parity errors in those sets and a reset of the cache alone (test plan);
  of its long seeds (`top_system_coh_l11` to `_l14`, 5,000 a port) `_l12_client` and
  `_l13_client` passed (127 s and 118 s) on an earlier tree of this release, before the
  errors in the L1s' sets, and all eight are among the 20 above.

Weaknesses found and left:

- Coding standard: four modules are past the split guideline of about 600 lines of logic and
  are not split yet: `gib_tag_exec` (880 lines of logic with the snoop filter's T4 decisions,
  the monitor's disarms and the error read entries), `gib_tag_pipe` (783), `gib_bank` (1,209,
  mostly connections) and `gib_regs_file` (653).
- Snoop filter: the port's ARREADY also passes through the ACE decode and the tracking read
  acceptance (the port's worst path, +29.2 ps after synthesis on this tree; Layout); a port
  hands the snoop crossbar one response every two
  cycles, and each port has one snoop at a time outstanding to its L1; a maintenance pass
  waiting for a back-invalidation spins through T1. Not covered by a test: a directory entry
  with bad parity met with every `SNP_CTRL.EN` bit clear or as a miss's victim, two snoop error
  events of one kind in one bank at once, `SNP_ERR_COUNT` reaching its maximum by events alone.
  `SNP_CTRL.EN` changed while a port holds lines is not defined by the snoop filter chapter
  (its Registers rule forbids it) and not tested. The L1
  model has one CPU operation outstanding at a time (its write-back buffer runs beside it), so
  the races come from several L1s and DMA, not from one L1 with several misses.
- Reorder buffer: the slot's drained flag (`slot_drained_q`) and the fill check beside it are
  redundant logic (the mutant rc3 on it is proved equivalent); kept.
- Write-back batching: a read of a held victim's line is answered from the victim buffer, but
  a write to it (and an atomic) still drains the batch and waits for the writeback's write
  response (one DRAM exit plus the batch). A bank
  holding victims keeps its clock gate open, `qactive` high and long-idle retention off until
  the drain (the hold time bounds it). The new logic is not synthesized; the eager clean puts
  the pseudo-LRU victim select into the maintenance path at T4.
- A waiting flit with write data still blocks its port's later flits in the request crossbar
  (line data is not queued per bank); under sustained overload of one bank the per-port queues
  only delay the block. A regulated partition's misses beyond its cap wait in the replay queue.
- Way lockdown: a fetch and lock retries at once while no MSHR above the demand reserve is
  free; `LOCK_WAYS` is not checked against a way shutdown in progress (software must not lock
  a way while it is shut down); a tag parity error in a window line loses it (the next access
  zero-fills it again); only two windows, power-of-two sized and aligned.
- Regulation: while a regulated partition is below its minimum, every other partition leaves
  `MIN_RESV` MSHRs free; the minimum-share test shows the guarantee holds but no setup was
  found where the reserve is needed; soft mode past the maximum against a busy partition is
  not reached at the top level; the held-cycle counter lags two cycles at each end of a hold.
- Interaction of the features, not tested together: a maintenance fetch-and-lock step meets
  the regulation's per-bank cap check with the partition field of its step pass; write-back
  batching with the full-system test, lockdown or regulation.
- Hints: a physical page mapped by several ports uses the lowest-index entry (the prefetcher
  does not know an access's port); `hint_valid` does not raise QACTIVE; no formal proof of the
  hint table.
- Full-system test: resets now also cut a whole-cache maintenance command or a quiesce; plain
  invalidate under traffic is not modelled. A random-initial-state run always uses Verilator's
  seed 1 (`+verilator+seed` is not passed), so each build sees one initial state; the plain
  and the coverage-instrumented builds differ.
- Coverage: the largest uncovered logic is in the bank's hazard decisions (an unarmed
  exclusive write with the response buffer full, an illegal atomic or one whose own fetch got
  a memory error, a fill or scrub dropped, replays for a full response buffer) and prefetch
  events for an atomic that hits a prefetched line.
- Formal: the proofs assume the neighbouring units' rules (demand reserve, release after
  fill, sequencer answers), which bound checkers assert at run time. The two equivalent
  mutants are proved with SymbiYosys miters (`dv/mutants/equiv.sh`), not eqy or mcy, which
  cannot match their RAM read registers: rc12 in the prefetcher's chain walk, and rc3 in the
  port's reorder buffer (the slot's drained flag is never needed since a read return carries
  only the halves its beats use; the flag is redundant logic, kept). The rc3 miter assumes the
  port's rule for the halves a slot expects, which is checked by reading the port, not proved
  on the whole port.

Behaviour to know:

- A tag parity error in a way that an L1 holds loses that line's directory entry with its tag:
  it raises `ERR_TAG_PARITY` (enabled at reset) with the set in the error log, and software
  must treat it as a loss of coherence for that set (errors chapter; `top_snoop_tag_parity_held`).

- Clock gating is on after reset (`cg_enable` = 1, 8 idle cycles); retention on long idle is
  off; the quiesce policy keeps dirty lines in retention unless `q_clean_first` is set.
- A maintenance clean or clean-invalidate reports DONE only after the write responses of
  the writebacks it waits for, the victims held by write-back batching included, so a memory
  that holds back B holds back DONE (maintenance chapter).
- An AXI5 atomic on a coherent port takes no RACK; every read does (integration chapter).
- A dirty line with a poisoned word fails every atomic to it (SLVERR) until a write covers
  the word (atomics chapter).
- `qactive` is combinational from `s_arvalid`/`s_awvalid` (the Q-channel rule that QACTIVE
  shows a waiting request without a clock); constrain it at integration.
- The prefetcher is on after reset (`PF_CTRL.PF_ENABLE` resets to 1); way lockdown,
  cache-as-RAM, regulation and the hints are off after reset.
- `IRQ_ENABLE` resets to 0x0AE: the lockdown error interrupt (bit 7) is enabled, the
  regulation hold interrupt (bit 8) is not.
