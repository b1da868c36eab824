Test plan
=========

.. contents::
   :local:
   :depth: 1

Status
------

This plan lists every feature of the first release with the tests that cover it and its
cover points. The status column names the registered tests (``make test-one T=<name>``)
that cover a row and whether they pass in ``make test``; "planned" means no test exists
yet, mostly because the unit it needs is not built. A test that fails stays in the suite,
in ``dv/tests/known_failing.txt`` and in the README's known issues.

Method
------

- Testbenches are module-based SystemVerilog run in Verilator with assertions on
  (``--assert``) and the bound checkers of every unit and cell. Each test is a top module
  ``tb_<name>`` that prints exactly one ``TEST PASSED`` or ``TEST FAILED: <reason>`` line,
  has a cycle watchdog, and takes a fixed ``+seed=N`` with a default.
- Agents: AXI4 master BFM per slave port (with AWATOP and AxUSER), AXI4 memory slave
  model (programmable latency per ID, out-of-order and interleaved R beats, ``RREADY``-
  independent, backpressure on AR/AW/W, SLVERR/DECERR injection per line, poison storage),
  APB4 master, Q-channel controller.
- Expected values come from the transaction-level reference model, written from this
  specification: memory image, per-ID order, atomics and exclusive monitor, maintenance
  effects, error responses, and the prefetcher's history and delta tables (so that issued
  prefetch addresses and insertion levels are checked). The scoreboard compares every R
  beat, B response, master write and prefetch request against it. No expected value is
  taken from the design.
- Every functional test runs in both shipped configurations unless the row says
  otherwise; performance targets are measured in the main configuration.
- Random initial state: the random and reset tests are also built with
  ``--x-initial unique --x-assign unique`` and run with ``+verilator+rand+reset+2``.
- Coverage: 90 % of RTL lines and branches, every exclusion with a reason, and every cover
  point below (covergroups with plain crosses, read from the coverage database).

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 24 46 22 8

   * - Test
     - Checks
     - Cover points
     - Status
   * - ``tb_gib_pkg``
     - ``bank_of``/``set_of``/``tag_of`` against ``line_of`` on random and corner line
       addresses; ``cfg_check`` accepts both shipped records and refuses each illegal
       field; ``fold_partition``, ``pc_context``
     - each refused field
     - planned
   * - ``tb_gib_fifo`` (depths 1, 3, 4, both fall-through settings)
     - against a queue model under random push/pop; full and empty rules; count
     - full, empty, push at full with pop, fall-through pop
     - passes: ``fifo``
   * - ``tb_gib_reg_slice``, ``tb_gib_skid_buffer``
     - order, no loss or duplication under random backpressure; full throughput;
       ``in_ready`` registered (skid)
     - stall, back-to-back
     - passes: ``reg_slice``, ``skid_buffer``
   * - ``tb_gib_rr_arbiter``, ``tb_gib_wrr_arbiter``
     - one-hot grant; grant within N (round-robin); grant shares match weights over a
       long window; holder drop moves the pointer
     - each weight value, weight 0
     - passes: ``rr_arbiter``, ``wrr_arbiter``
   * - ``tb_gib_credit_counter``
     - count against a model; take and give together
     - zero, full, take with give
     - passes: ``credit_counter``
   * - ``tb_gib_onehot_mux``, ``tb_gib_prio_enc``, ``tb_gib_lzc``
     - exhaustive (small N) or random against a reference function
     - zero input, every index
     - passes: ``onehot_mux``, ``prio_enc``, ``lzc``
   * - ``tb_gib_ram_1p``, ``tb_gib_ram_1r1w``
     - read after write, read hold, same-address read/write old data, retention keeps
       contents, power off loses them
     - retain, power off, back-to-back
     - passes: ``ram_1p``, ``ram_1r1w``
   * - ``tb_gib_clock_gate``
     - no glitch on ``gclk`` for ``en`` changing in either phase; ``test_en`` forces on
     - en rise/fall in each phase
     - passes: ``clock_gate``
   * - ``tb_gib_sync_2ff``, ``tb_gib_reset_sync``, ``tb_gib_pulse_sync``,
       ``tb_gib_handshake_sync``
     - two asynchronous clocks with random ratios and phases: latency bounds, each pulse
       once, every word once in order unchanged; asynchronous assert, synchronous
       release
     - clock ratios below and above 1
     - passes: ``sync_2ff``, ``reset_sync``, ``pulse_sync``, ``handshake_sync``
   * - ``tb_gib_secded``
     - encoder against an independent H-matrix table; every single-bit error corrected
       (72 positions, random data); every double-bit error detected; poison always
       uncorrectable; pipelined and combinational decoders
     - each error position, poison
     - passes: ``secded``
   * - ``tb_gib_port``
     - one port against a crossbar-and-bank model with random return order and delay:
       burst split, slots, per-ID order, non-interleaved R, B after all lines, worst
       response, local SLVERR completion, atomics and exclusive encoding, hold and busy,
       wake timing
     - see AXI features below
     - passes: ``port_*`` (45 tests, both configurations)
   * - ``tb_gib_req_xbar``, ``tb_gib_rsp_xbar``
     - bank select by hash, weighted shares, credits never exceeded, per-port-per-bank
       order, prefetch only with no port request and two credits, response routing,
       halves kept together
     - credit zero, all ports on one bank, weights
     - passes: ``req_xbar*``, ``rsp_xbar*``
   * - ``tb_gib_bank``
     - one bank against a flit driver and a memory-interface model with the reference
       model: lookup, merge, replay causes, victims, fills, ECC, atomics, exclusives,
       maintenance steps, events
     - see bank features below
     - passes except the known-failing ``bank_atomic*``, ``bank_excl*``, ``bank_maint*`` (units
       not built) and ``bank_eccwr*`` (open defect)
   * - ``tb_gib_mem_if``
     - against the AXI memory model: one AR per miss with ``ARID`` = MSHR index, fill
       assembly with interleaved out-of-order beats, writebacks with poison in
       ``WUSER``, write ledger, error propagation, write priority past high water
     - interleave depth, high water, errors
     - passes: ``mem_if*``

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 24 54 14 8

   * - Test
     - Purpose
     - Configurations
     - Status
   * - ``tb_top_smoke``
     - Directed: read miss, read hit, write hit, write miss, eviction with writeback,
       one burst spanning banks, through every unit end to end
     - both
     - passes: ``top_smoke``, ``top_smoke_client``, ``top_evict``, ``top_evict_client``
   * - ``tb_top_random``
     - Random traffic on all ports (mixed operations, burst types, sizes, IDs, AxUSER,
       random backpressure on every channel, random memory latency) against the
       reference model; several seeds
     - both
     - passes: ``top_random``, ``top_random_s2``, ``top_random_client``
   * - ``tb_top_errors``
     - ECC and parity injection through the RAM models' test backdoor, memory error
       injection through the memory model; every row of the error table
     - both
     - partly: memory read and write errors in ``top_memerr``, ``top_memerr_client``; ECC and
       parity at the bank level (``bank_ecc*``); the rest planned
   * - ``tb_top_reset``
     - Reset asserted under random traffic at random cycles, then traffic again; no
       hang, no stale response, tags swept
     - both
     - passes: ``top_reset``, ``top_reset_client``
   * - ``tb_top_xinit``
     - The random traffic test from random initial state; every control output known
       after reset
     - both
     - passes: ``top_xinit``, ``top_xinit_client``
   * - ``tb_top_atomics``, ``tb_top_exclusive``
     - Every AWATOP, size, endianness and alignment; exclusive pairs across ports and
       IDs, monitor replacement
     - both
     - planned
   * - ``tb_top_maint``
     - Clean, invalidate, clean-invalidate by range, set/way and whole cache, under
       traffic; way shutdown and power-up
     - both
     - planned
   * - ``tb_top_power``
     - Clock gating and wake, retention, Q-channel accept, deny and every state
     - both
     - planned (``top_tieoff``, ``top_tieoff_client`` check only the tied Q-channel)
   * - ``tb_top_apb``
     - Register access through the clock crossing, reset values, error logs,
       interrupt status, enable and raw, counters
     - both
     - planned (``top_tieoff``, ``top_tieoff_client`` check only the tied APB)
   * - ``tb_top_race_*``
     - The six races below, one test each
     - both
     - planned
   * - ``tb_top_perf_hit_latency``
     - Read hit latency
     - main
     - passes: ``top_perf_hit_latency``
   * - ``tb_top_perf_hit_bw``
     - Hit bandwidth
     - main
     - passes: ``top_perf_hit_bw``
   * - ``tb_top_perf_miss_bw``
     - Miss bandwidth
     - main
     - passes: ``top_perf_miss_bw``
   * - ``tb_top_perf_power``
     - Power timing
     - main
     - planned
   * - ``tb_top_perf_prefetch``
     - Prefetch benefit and accuracy
     - main
     - planned

Features and cover points
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 26 44 8

   * - Feature
     - Tests
     - Cover points
     - Status
   * - AXI reads
     - ``tb_gib_port``, ``tb_top_random``, ``tb_top_smoke``
     - burst INCR/WRAP/FIXED x length (1, 2-4, 5-16, 17-256) x size (1 to 16 bytes) x
       aligned/unaligned; lines per burst (1, 2, more than the free slots); same-ID
       back-to-back; ID table full; slots exhausted; ``ARCACHE[2]`` 0 and 1
     - planned
   * - AXI writes
     - ``tb_gib_port``, ``tb_top_random``
     - same crosses as reads; partial and full-line strobes; W before AW and after;
       B with worst response over lines
     - planned
   * - Unsupported requests
     - ``tb_gib_port``, ``tb_top_errors``
     - each row of the unsupported-request table, on R and on W
     - planned
   * - AxUSER
     - ``tb_gib_port``, ``tb_top_random``
     - PC port and non-PC port; partition below and at or above the configured count;
       no-prefetch set and clear
     - planned
   * - Request crossbar
     - ``tb_gib_req_xbar``, ``tb_top_random``
     - every port to every bank; credit count zero; weights 0, 1, 15; prefetch refused
       for a requested bank and for fewer than two credits
     - planned
   * - Response crossbar
     - ``tb_gib_rsp_xbar``, ``tb_top_random``
     - two banks to one port in one cycle; halves kept together; bank waiting on ready
     - planned
   * - Tag pipeline outcomes
     - ``tb_gib_bank``, ``tb_top_random``
     - hit, miss with allocation, merge as secondary (1 to 4), replay cause (each of the
       causes of the replay rule), replay re-entry when eligible, admission held by the
       replay rule
     - planned
   * - Victims
     - ``tb_gib_bank``, ``tb_top_random``
     - invalid way, clean victim, dirty victim, victim buffer full (replay), hit on a
       victim-buffer line (replay until write done), partition mask limiting ways, all
       ways reserved
     - planned
   * - Fills and MSHRs
     - ``tb_gib_bank``, ``tb_gib_mem_if``, ``tb_top_random``
     - demand, prefetch, write-merged, no-allocate, full-line write install; demand
       reserve reached; all MSHRs busy; out-of-order and interleaved returns
     - planned
   * - Responses
     - all top-level tests
     - OKAY, EXOKAY, SLVERR, DECERR on R and on B, per 128-bit response
     - planned
   * - Atomics
     - ``tb_top_atomics``, ``tb_gib_bank``
     - type x operation x endianness x size; compare at lower and upper half; compare
       match and mismatch; hit, miss, pending fill, line in victim buffer; illegal
       encodings
     - planned
   * - Exclusives
     - ``tb_top_exclusive``, ``tb_gib_bank``
     - success; fail (never armed, disarmed by another port's write, by an atomic, by
       invalidate, entry replaced); exclusive wider than a line; exclusive merging into an
       MSHR
     - planned
   * - ECC and parity
     - ``tb_top_errors``, ``tb_gib_bank``, ``tb_gib_secded``
     - corrected in each word; uncorrectable clean, dirty, victim; poisoned read; poison
       cleared by a full-word write; partial write into a poisoned word; tag parity in
       each way, on valid and invalid entries
     - planned
   * - Memory errors
     - ``tb_top_errors``, ``tb_gib_mem_if``
     - read SLVERR and DECERR with targets read, write, exclusive, atomic, prefetch;
       write SLVERR and DECERR
     - planned
   * - Error logs and interrupt
     - ``tb_top_apb``, ``tb_top_errors``
     - each kind logged; overflow; counter saturation; status clear; enable masks
     - planned
   * - Maintenance
     - ``tb_top_maint``
     - operation x scope; range of one line, within a bank, across banks; clean and dirty
       lines; under traffic; done with error and with write
     - planned
   * - Way shutdown and power-up
     - ``tb_top_maint``, ``tb_top_power``
     - shutdown with pending fill into the way; power-up sweep; allocation after
       power-up; all ways but one shut down
     - planned
   * - Clock gating and retention
     - ``tb_top_power``, ``tb_top_perf_power``
     - gate and ungate of every bank; each wake cause; retention enter and exit;
       prefetcher gate
     - planned
   * - Q-channel
     - ``tb_top_power``
     - every state and legal transition; accept clean and dirty, each ``q_clean_first``
       value; deny with a pending request; reset in Q_STOPPED and in Q_RUN
     - planned
   * - Prefetcher
     - ``tb_top_perf_prefetch``, ``tb_top_random``
     - each event kind; event dropped; issue MRU, LRU, none; buffer full with MRU and LRU
       candidate; buffer release on a demand hit to a line not prefetched; throttle demote,
       stop and recovery; candidate outside the page; walk ended by an overwritten link
     - planned
   * - Registers and APB
     - ``tb_top_apb``
     - every register read and write; ``pslverr`` on an unmapped address; back-to-back
       accesses; ``pstrb`` partial
     - planned
   * - Reset and initial state
     - ``tb_top_reset``, ``tb_top_xinit``
     - reset during a fill, during a writeback, during a maintenance operation, during
       quiesce
     - planned

Performance tests
-----------------

.. list-table::
   :header-rows: 1
   :widths: 20 56 16 8

   * - Test
     - Method
     - Pass if
     - Status
   * - Read-hit latency
     - Line preloaded; cache idle and the bank gated (more than 16 idle cycles, clock
       gating on, retention off); one AR; cycles from the AR handshake cycle to the
       first cycle with ``s_rvalid`` high; repeated for every port and every bank
     - at most 10 cycles
     - planned
   * - Hit bandwidth
     - Ports 0 to 3 issue 64-byte line reads (``ARLEN`` 3, 128-bit) to preloaded lines
       spread over all banks, at least four outstanding per port, ``RREADY`` high; R
       bytes over a 10,000-cycle window after warm-up
     - at least 85 % of 64 bytes a cycle
     - planned
   * - Miss bandwidth
     - Memory model with 150 cycles from AR handshake to first R beat, R beats every
       cycle, unlimited outstanding; ports 0 to 3 stream line reads to distinct cold
       lines, prefetch off; bytes on the master R channel over a 10,000-cycle window
     - at least 24 bytes a cycle
     - planned
   * - Power timing
     - (a) Cycles from the first idle cycle of a bank to its gate enable low, default
       settings; (b) clean idle cache: cycles of ``clk`` from ``qreqn`` low to
       ``qacceptn`` low, both ``q_clean_first`` values
     - (a) at most 16; (b) at most 64
     - planned
   * - Prefetch benefit
     - The project's kernel: four cores (ports 0 to 3) stride with different PC-local
       deltas over shared 4 KiB pages; run with ``pf_enable`` 0 and 1, same seed; demand
       misses from the miss counters; accuracy = useful / (useful + useless)
     - misses at least 40 % fewer, accuracy at least 70 %
     - planned

Races
-----

Each race has its own directed test; the memory model's per-ID latency and response delay
open the window, and the test sweeps the trigger over every cycle of the window with a
fixed seed. Each test checks the final memory image and every response against the
reference model, and a cover point marks that the window was hit.

.. list-table::
   :header-rows: 1
   :widths: 26 58 8

   * - Race
     - How the test reaches it
     - Status
   * - QREQn while a fill and a dirty eviction to one set are in flight
     - Fill every way of a set with dirty lines; a read miss to the set allocates an MSHR
       and moves a dirty victim to the victim buffer; the memory model delays both the
       fill and the writeback's B; ``qreqn`` falls at each cycle of that window.
       Checks: ``qacceptn`` only after the fill is written and the B returned, both
       ``q_clean_first`` values, no lost line after exit (read back)
     - planned
   * - Range clean-invalidate against a write merging into a pending MSHR in the range
     - A read miss to line X with long memory latency; a write to X merges into its
       MSHR; the clean-invalidate of a range holding X is started over APB before and
       after the merge, at each cycle of the window. Checks: after done, X is not in the
       cache (a later read misses) and memory holds the write
     - planned
   * - AtomicCompare to a line whose victim is still in the buffer
     - Make X dirty, evict it by misses to its set, delay its writeback B; send an
       AtomicCompare (match and mismatch, both halves) to X while the entry waits.
       Checks: the atomic waits for the B, then fetches X; returned old value and final
       value
     - planned
   * - A prefetch fill landing in a way being shut down
     - Restrict a partition to way W; train a stride so the prefetcher issues into a set
       of that partition; with long memory latency start the shutdown of W while the
       prefetch MSHR holds W. Checks: the shutdown waits for the fill, then invalidates
       the line (useless event), the way powers down, no later hit in W
     - planned
   * - The history ring overwriting an entry the trainer walks
     - Smallest configuration (32 entries): one PC with a long chain, then a burst of
       events from other contexts faster than the trainer, so the ring wraps onto the
       chain during the walk. Checks: the walk ends at the overwritten link, the trained
       deltas equal the reference model's
     - planned
   * - An uncorrectable error on a dirty victim
     - Write X (dirty); flip two bits of one word of X in the data RAM through the RAM
       model's test backdoor; evict X. Checks: the writeback has ``WUSER`` poison on
       that word only, ``ERR_ECC_UNCORR_VICT`` logged with word and syndrome, ``irq``
       high, the other words intact in memory, a later read of X gets SLVERR on that
       word's beats from the memory model
     - planned

Formal proofs
-------------

Each property is proved with SymbiYosys on the unit's control block (Yosys reads
immediate assertions or one-expression clocked assertions) and also written as concurrent
SVA in the bound checker, which runs in every Verilator test.

.. list-table::
   :header-rows: 1
   :widths: 24 68 8

   * - Block
     - Properties
     - Status
   * - MSHR allocator
     - never allocates a busy entry; at most one allocation per cycle, one-hot; a
       prefetch allocates only with more than ``mshr_demand_reserve`` free; free count
       equals the number of idle entries; an entry is freed only after its fill
     - planned
   * - Bank credits
     - crossbar credits plus queue occupancy plus credits in flight equal
       ``bank_queue_depth`` at all times; the crossbar never sends at zero credits; the
       queue never overflows
     - planned
   * - Prefetch buffer
     - first-in first-out order; occupancy at most 16; when full only an MRU candidate
       is accepted and it replaces the oldest; release on flow 4 pops in order
     - planned
   * - Q-channel state machine
     - only the transitions of the AMBA Low Power Interface Specification; ``qacceptn``
       falls only with every port not busy and every bank idle; ``qacceptn`` low and
       ``qdeny`` high never together; ``qdeny`` falls only after ``qreqn`` rises
     - planned
   * - Common cells
     - round-robin and weighted arbiters (one-hot, no starvation bound), FIFO (count,
       full, empty, order), credit counter (bounds)
     - planned

Mutation testing
----------------

Thirty one-line RTL faults, drawn once with ``shuf`` across the units (half in control
logic), are kept in one table (old text, new text, the test that catches it). Each is
applied to a copy and run against its test in the smallest configuration that has the
line. A surviving mutant gets a new test or is proved equivalent with eqy or mcy; at most
two are waived, each with a reason. Status: planned.
