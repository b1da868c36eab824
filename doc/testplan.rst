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
     - passes: ``port_*`` (49 tests, both configurations, including ``port_fixed_excl*``
       and ``port_random_fixed_excl*``: FIXED exclusive bursts of up to one line)
   * - ``tb_gib_req_xbar``, ``tb_gib_rsp_xbar``
     - bank select by hash, weighted shares, credits never exceeded, per-port-per-bank
       order, prefetch only with no port request and two credits, response routing,
       halves kept together
     - credit zero, all ports on one bank, weights
     - passes: ``req_xbar*``, ``rsp_xbar*``
   * - ``tb_gib_bank``
     - one bank against a flit driver and a memory-interface model with the reference
       model: lookup, merge, replay causes, victims, fills, ECC, atomics, exclusives,
       maintenance steps, events; every victim of back-to-back same-set misses and hits
       against the testbench's own tree pseudo-LRU (``bank_plru*``, plain and partitioned)
     - see bank features below
     - passes except the known-failing ``bank_atomic*``, ``bank_excl*``, ``bank_maint*`` (units
       not built into the bank); ``bank_wdbfull*`` (write data credits exhausted, reads past
       a write without a credit), ``bank_fillovl*`` (fill responses of back-to-back fills
       overlap), ``bank_wrrate*`` (one write hit every two cycles)
   * - ``tb_gib_mem_if``
     - against the AXI memory model: one AR per miss with ``ARID`` = MSHR index, fill
       assembly with interleaved out-of-order beats, writebacks with poison in
       ``WUSER``, write ledger, error propagation, write priority past high water;
       AR and AW channels independent (``mem_if_ar_stall*``: ARREADY held low while
       writebacks drain; ``mem_if_aw_stall*``: AWREADY and WREADY low while fills arrive);
       crossbar write data credits (``req_xbar_wdcredit*``)
     - interleave depth, high water, errors
     - passes: ``mem_if*``, ``req_xbar_wdcredit*``; ``req_xbar_hol*`` (a port's reads to one
       bank pass its read waiting for a blocked bank)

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
   * - ``tb_top_vahint_ops``
     - Virtual-address hints (:doc:`vahint`): every hint operation, reserved op and
       out-of-range port, replacement when the table is full, flush, ``VAH_STATUS`` and
       the hint counters against the reference model
     - both
     - passes: ``top_vahint_ops``, ``top_vahint_ops_client``
   * - ``tb_top_vahint_inval``
     - Page and port invalidation under prefetch traffic; every issued prefetch (address,
       level) against the model with the lookup sample points of :doc:`vahint`
     - both
     - passes: ``top_vahint_inval``, ``top_vahint_inval_client``
   * - ``tb_top_vahint_window``
     - Hints pointing outside the DRAM windows, windows disabled and partly covering: no
       prefetch outside the windows; ``VAH_CNT_WINDOW``, ``VAH_CNT_NOHINT``
     - both
     - passes: ``top_vahint_window``, ``top_vahint_window_client``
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
   * - ``tb_top_system``
     - Full-system random test (``gib_test_system``): every port at once issues random
       reads, writes (narrow, unaligned, partial strobes, INCR, WRAP, FIXED), no-allocate
       reads, reads and partial writes of persistent SLVERR and DECERR pages, and one at a
       time atomics of every AXI5 kind, size and endianness (exact against
       ``gib_ref_atomic``) on a line of a page all ports share and on a private line,
       exclusive pairs, and AtomicStore ADD on one shared counter; random valid delays, R/B
       backpressure, memory latency 20-200 with out-of-order returns, SLVERR on one read in
       29, writeback errors. A control process issues meanwhile, in random order (every kind
       each round), over APB: prefetch enable, thresholds and epoch, partition way masks;
       maintenance by range, set and way and whole cache; way shutdown and power-up; power
       settings and a Q-channel quiesce (both policies alternating, stopped state checked,
       memory image with clean-first) with QREQn falling and rising at random points; and
       reset under traffic. An injector puts 1- and 2-bit errors into the data and tag
       arrays (``gib_tb_err_inj``: only errors the Errors chapter makes invisible to a
       requester). Every response is checked as it arrives; each seed ends with a
       read-back, a whole-cache clean and the memory image against the model and the
       atomic image. Fails if a control kind never ran. ``make test`` runs two seeds per
       configuration of 2,000 transactions per port; ``make test-system`` six more per
       configuration of 20,000
     - both
     - registered (``dv/tests/mk/dvtop_system.mk``): ``top_system_s1*``, ``top_system_s2*``
       (make test), ``top_system_l11*`` to ``top_system_l16*`` (make test-system). Known
       failing: every seed run (smallest configuration, seeds 1 to 6) ends in the
       clean-first quiesce hang after a tag parity error that ``top_qch_clean_cases_c4*``
       isolates; a seed of 200 transactions per port that saw no clean-first quiesce passed
   * - ``tb_top_system_coh``
     - Coherent variant of the full-system random test (``gib_test_system_coh``, an extension
       of ``gib_test_system``; :doc:`snoop`): the same run with ``SNP_CTRL.EN`` set for every
       coherent port and each coherent port driven by its L1 model instead of its AXI agent.
       Each L1 runs loads and stores of 1 to 8 bytes, line loads and stores (MakeUnique,
       CleanUnique), loads for ownership, ReadOnce, WriteUnique, evictions (WriteBack, Evict,
       silent) and flushes over 16 lines of the hot page, lines of the crowded sets and
       private lines that overflow it; loads and far AtomicLoad ADDs of the shared counter (in
       its exact end count); loads, stores and ReadOnce of the persistent error pages
       (answered with the page's error, nothing installed). The other ports run the system
       test's traffic, two in five of their bursts on the L1s' lines; the control process
       (prefetch, way masks, maintenance, way shutdown, quiesce, reset) and the injector run
       as there, its two-bit data errors (clean lines only, refetched transparently) also in
       the sets of the L1s' lines, half of them aimed there, so that refetches of held lines,
       their back-invalidations and tracking reads meeting an uncorrectable word happen under
       the traffic (:doc:`snoop`, Refetch). Four variants (``+variant``) weight the line
       pools, the evictions and the snoop answers (delays, ``ACREADY``, silent evictions,
       ReadClean dropping the line, ReadClean and ReadNotSharedDirty loads). Checks: the
       system test's (reference model on every other port's data and responses, atomic image,
       memory image), the coherence checker (every L1 load against the golden image that holds
       every L1 store; at most one unique holder; every held line valid in the cache and
       marked in the directory, each cycle), the error-page answers, ``SNP_SENT`` and
       ``SNP_DIRTY`` against the L1s' counts since the last reset, ``SNP_ERR_COUNT``
       unchanged, and after the L1 flush and a whole-cache clean-invalidate the memory against
       the golden image; the ports then go back to their AXI agents (``SNP_CTRL.EN`` cleared)
       for the read-back and the final clean. Fails if no back-invalidation, L1 WriteBack or
       error-page access happened, if no two-bit data error went into a set of the L1s' lines,
       and in variant 4 if no snoop was answered from a write-back buffer; prints the two-bit
       errors in the L1s' sets (and in lines an L1 model held then), ``SNP_BACKINV`` and the
       uncorrectable ``ERR_COUNT``. The stopped-state memory check of a clean-first quiesce
       leaves out lines an L1 holds dirty, and its handshake count covers the AXI agents'
       ports only. Left out: tag parity errors in sets that an L1 line maps to (a reported
       loss of coherence for that set, which the checker cannot follow: :doc:`snoop`, Bank
       implementation, Tag parity error), and tag parity errors altogether in variants 2 to 4
       (see the status); the one-in-29 fill errors on the L1s' lines (the L1 model fails an
       error answer to CleanUnique or MakeUnique; the error pages cover tracking-read fill
       errors); a reset of the cache alone while L1s hold lines (the chapter defines none: the
       L1 models are reset with the cache, and ``SNP_CTRL.EN`` is set again before they
       start); L1 accesses to the atomic and exclusive lines other than the counter, and
       exclusives and the spinlock from the L1s; ``SNP_CTRL`` changed with lines held;
       ``CRRESP.Error``, ``CDPOISON``, snoop timeouts and directory parity errors (the snoop
       filter tests below)
     - both
     - registered (``dv/tests/mk/dvtop_syscoh.mk``): ``top_system_coh_s1`` to
       ``top_system_coh_s4`` and their ``_client`` twins (make test, seeds 1 and 2, variants 1
       to 4), ``top_system_coh_l11*`` to ``top_system_coh_l14*`` (make test-system, 5,000 per
       port; ``_l12_client`` and ``_l13_client`` pass, the others were not run).
       Pass: the four main-configuration variants (400 operations or bursts per port, 41,000
       to 49,000 cycles; 13 to 21 two-bit data errors in the L1s' sets, 5 to 8 of them in a
       line an L1 held) and ``_s1_client`` to ``_s4_client`` (1,000 per port, 104,000 to
       129,000 cycles; 37 to 63 in the L1s' sets, 14 to 25 in a held line). Variant 1 injects
       tag parity errors, variants 2 to 4 none
   * - ``tb_top_xinit``
     - The random traffic test from random initial state; every control output known
       after reset
     - both
     - passes: ``top_xinit``, ``top_xinit_client``
   * - ``tb_top_atomics``, ``tb_top_exclusive``
     - Atomics from every port on shared counters (exact final values and returned
       sequences), a spinlock of exclusive pairs across four ports, AtomicCompare
       contention and every size, atomics on misses and on lines whose victim waits in the
       victim buffer (race cover point checked), random mixed traffic, illegal forms
     - both
     - passes: ``top_atomic_counters*``, ``top_excl_spinlock*``, ``top_atomic_cas*``,
       ``top_atomic_miss*``, ``top_atomic_random``, ``top_atomic_random_s2``,
       ``top_atomic_random_s3``; known failing: ``top_atomic_illegal*`` (reserved AWATOP
       encoding: the chapters disagree on an R beat), ``top_atomic_random_client``.
       ``top_atomic_dirty_ue*`` (``dv/tests/mk/dvtop_gaps.mk``): an atomic of every kind on
       a dirty line with an uncorrectable word in every bank (SLVERR on B and R, no write,
       the word poisoned: SLVERR on the beats of its 128-bit granule, the rest intact; a
       full-line write clears it and an atomic then executes exactly); cover property
       ``c_atomic_dirty_ue`` of ``gib_tb_post_cov`` (an atomic finding an uncorrectable word
       in a dirty line at D2), checked by ``make coverage``
   * - ``tb_top_excl_monitor``
     - The exclusive monitor against its model (``gib_ref_excl_cache``, one reservation per
       port and ID across banks): ``top_excl_maint_inval`` (an exclusive read, then an
       invalidate of its line by range, by set and way over every way of the set, or of the
       whole cache: the exclusive write answers OKAY and writes nothing), ``top_excl_id_banks``
       (an exclusive read in bank 0, a plain write of the same ID, an exclusive read in bank 1:
       the exclusive write to bank 0 answers OKAY, the plain write's bytes stay; the one to
       bank 1 answers EXOKAY)
     - both
     - pass in both configurations
   * - ``tb_top_maint``
     - Clean, invalidate, clean-invalidate by range, set/way and whole cache, under
       traffic; way shutdown and power-up
     - both
     - partly: ``top_maint_clean*`` (range clean: each dirty line in the range written once,
       none outside, a second clean writes nothing), ``top_maint_inval*`` (range
       clean-invalidate, whole-cache clean, invalidate of dirty lines discards them),
       ``top_maint_traffic*`` (operations under random traffic), ``top_maint_setway*``
       (clean, invalidate, clean-invalidate by set and way under traffic: a directed line
       alone in a reserved way, memory image, WROTE, later hits and misses, the discarded
       dirty data adopted by the reference model), ``top_maint_whole*`` (whole-cache
       clean and clean-invalidate under traffic, invalidate under read traffic, and the
       sweep's throughput against the Maintenance engine chapter), ``top_maint_way*`` (way
       shutdown and power-up under traffic, allocations and installs observed by the
       bank probe ``gib_tb_maint_cov``, the partition fallback, the refused shutdown of the
       last way on, no-op way commands), ``top_maint_way_noen*`` (every way that is on
       disabled: misses allocate into the ways on, the fallback of the Maintenance engine
       chapter)
   * - ``tb_top_power``
     - Clock gating and wake, retention, Q-channel accept, deny and every state
     - both
     - registered (``dv/tests/mk/dvtop_pwr.mk``): ``top_perf_clock_gate*`` (gate closing of
       every bank and the prefetcher at three settings, gating off), ``top_perf_qaccept*``
       (accept on a clean idle cache with both policies, QACTIVE, stopped state, exit),
       ``top_qch_deny*`` (denial with requests waiting, accept with nothing waiting, accept
       with requests held), ``top_qch_traffic*`` (repeated quiesce under random traffic with
       both policies, reset values; ``_ret``: gating, long-idle retention, wake time 7),
       ``top_retention*`` (long-idle entry, wake time of the first read and write, data kept);
       all pass; the controller's unit tests pass (``pwr_*``). Registered in
       ``dv/tests/mk/dvtop_gaps.mk``: ``top_qch_race_sweep*`` (QREQn at every cycle of the
       race window, below; the main configuration's sweep in four shards
       ``top_qch_race_sweep_p0_lo``, ``_p0_hi``, ``_p1_lo``, ``_p1_hi``), ``top_qch_reset*``
       (reset in Q_REQUEST, in Q_EXIT, and with QREQn held low through it),
       ``top_qch_exit_abort*`` (a requester breaking the LPI rules lowers QREQn again in
       Q_EXIT: back to Q_STOPPED, outputs low, ports held, then a legal exit with no line
       lost), ``top_pwr_wake*`` (a gated bank woken by a maintenance request
       and by a prefetch flit), ``top_qch_clean_cases_c1*`` to ``_c3*`` (clean-first quiesce
       under traffic with a way shut down, with long-idle retention on, with both); results
       in the README's known issues
   * - ``tb_top_wbpwr_eager_gate``
     - Eager write-back passes of bank 0 against its clock gate while DRAM is busy: 60 tries,
       the start of the passes swept over the bank's idle count, then wakes at random
       spacing; ``a_closed_only_idle`` of ``gib_pwr_gate_chk`` never fires, data against the
       model; passes (probe ``gib_tb_eager_probe``) and gate closures between two passes of a
       try required non-zero
     - both
     - pass in both configurations: ``top_wbpwr_eager_gate*`` (``CG_IDLE_CYCLES`` 3 and
       ``EAGER_INTERVAL`` 16, smallest 5 and 13) and ``top_wbpwr_eager_gate_reset*`` (reset
       values 8 and 16)
   * - ``tb_top_apb``
     - Register access through the clock crossing, reset values, error logs,
       interrupt status, enable and raw, counters
     - both
     - passes: ``top_apb_regs*`` (every register's reset value and access type, the
       lockdown registers' write rules included, unmapped and illegal accesses), ``top_apb_errors*`` (memory and ECC error logs, interrupt),
       ``top_apb_counters*`` (counters against the traffic's counts), ``top_apb_config``
       (partition masks, port weights, prefetch enable through traffic) at several pclk
       periods and phases; ``top_tieoff*``; known failing: ``top_apb_config_client`` (port
       weight shares); the block's own tests pass (``regs_*``)
   * - ``tb_top_race_*``
     - The six races below, one test each
     - both
     - partly: the history-ring race (``top_pf_race``, ``top_pf_race_client``), QREQn
       against a fill and a dirty eviction (``top_qch_race``, ``top_qch_race_client``); the
       others planned
   * - ``tb_top_prefetch``
     - Prefetch with partitions (prefetch fills only in the partition's ways), with the
       no-prefetch hint (no training, no trigger) and with ways masked; data through the
       reference model
     - both
     - passes: ``top_pf_part*``, ``top_pf_nopf*``, ``top_pf_ways*``
   * - ``tb_top_arstall``
     - The memory holds ARREADY low while read misses evict dirty lines: the writebacks
       drain on AW and W meanwhile (the victim buffer drains independently of reads)
     - both
     - passes: ``top_arstall``, ``top_arstall_client``
   * - ``tb_top_perf_hit_latency``
     - Read hit latency
     - main
     - passes: ``top_perf_hit_latency``
   * - ``tb_top_perf_hit_bw``
     - Hit bandwidth
     - main
     - passes: ``top_perf_hit_bw``
   * - ``tb_top_perf_hit_narrow``
     - Read hits of single-beat reads from four ports (two in the smallest configuration)
       to one bank: at least 0.95 lines a cycle (the bank's lookup a cycle, each read one
       256-bit return)
     - both
     - ``top_perf_hit_narrow``, ``top_perf_hit_narrow_client``
   * - ``tb_top_maint_clean_read``
     - Reads of lines being cleaned while their writebacks wait 800 cycles for the write
       response: each answered within the read-hit target of 10 cycles, no memory read, the
       clean's writes exact
     - both
     - ``top_maint_clean_read``, ``top_maint_clean_read_client``
   * - ``tb_top_perf_miss_bw``
     - Miss bandwidth
     - main
     - passes: ``top_perf_miss_bw``
   * - ``tb_top_perf_wr_bw``
     - Write throughput, four ports of full-line writes to resident lines: at least the
       1.000 lines a cycle that the design held before the write data buffer
     - main
     - passes: ``top_perf_wr_bw``
   * - ``tb_top_perf_atomic``
     - Atomic throughput: AtomicStore ADD and AtomicLoad from every port to resident lines of
       bank 0 (one set each); atomics performed at the bank (bound probe, D2 with
       ``ex_exec``) per backlog cycle, a cycle in which at least one atomic waits to start in
       the bank (input queue, replay queue, or T1 to T3 up to the T3 that takes its lock), while
       every port streams: at least one per four cycles; the end-to-end rates (performed
       atomics and port completions per cycle) printed, not checked; every response and
       returned value against the reference model, lines read back
     - both
     - passes: ``top_perf_atomic``, ``top_perf_atomic_client`` (0.2500 per backlog cycle in
       both; every atomic performed at its first T3 pass)
   * - ``tb_top_perf_power``
     - Power timing; read hit latency from a gated bank
     - main (also run in the smallest configuration)
     - passes: ``top_perf_clock_gate`` (9 cycles, every bank and the prefetcher),
       ``top_perf_qaccept`` (8 cycles, both policies), ``top_perf_hit_latency_gated``
       (10 cycles, every port and bank from a closed gate), and the ``_client`` runs of the
       first two
   * - ``tb_top_perf_prefetch``
     - Prefetch benefit and accuracy on the four-core kernel (dv/tests/cases/)
     - main
     - passes: ``top_perf_prefetch`` (demand misses drop 43.7% at 99.0% accuracy);
       ``top_perf_prefetch_k1``, ``top_perf_prefetch_k2`` (``+kernel_seed=1, 2``: the
       strides rotated over cores and PCs, the page walks and the pool moved; each must meet
       both figures; results in the README)
   * - ``top_bw_regs``
     - Regulation registers 0x400 to 0x4FF (:doc:`bwreg`, Registers): reset values (``CAP`` =
       *N* / 4, ``BW_PERIOD`` 0x1000, ``MAX`` 0xFFFF for configured partitions), write masks
       with reserved bits 0, registers of partitions at or above ``NUM_PARTS`` read 0 and
       ignore writes, RO writes and every unmapped offset of the range answer PSLVERR, W1P and
       W1C read 0, misaligned and partial accesses refused, ``IRQ_ENABLE`` bit 8 resets 0;
       ``BW_RD_LINES`` counts with regulation off and ``CLEAR`` zeroes it
     - both
     - passes: ``top_bw_regs``, ``top_bw_regs_client``
   * - ``top_bw_cap``
     - Main: partitions 0 and 1 capped in hard mode (``MAX`` 30 and 20 lines per 500-cycle
       period), 2 uncapped; smallest: 0 capped (24 per 1,000 cycles), 1 uncapped; each on its
       own port, saturating line read misses, 150-cycle (smallest 60-cycle) memory. Regulation
       off: the uncapped partition alone, and every partition with the limits programmed (a
       capped one exceeds its ``MAX``: guarantee 1). Regulation on, 25 periods: each capped
       partition's lines at the AR handshake within ``MAXe`` + 1 of 25 ``MAXe`` and within 5 %
       of its setting, every whole period ``MAXe`` - 1 to ``MAXe`` + 1 for some period
       alignment the enabling write allows (guarantees 2, 3); the uncapped partition at least
       (alone - the ``MAXe`` sum) x (1 - capped x ``CAPe`` / *N*) per period (guarantee 4);
       bounded wait of every read; lines read equal the misses issued
     - both
     - passes: ``top_bw_cap`` (30.00 and 20.00 lines per 500-cycle period for ``MAX`` 30 and
       20, every whole period exactly ``MAX``; uncapped 65.72 against a floor of 21.14, 92.28
       alone), ``top_bw_cap_client`` (23.92 for 24; uncapped 61.68, floor 46.50)
   * - ``top_bw_min``
     - Partition 0 regulated with no maximum, on its own port with few reads outstanding,
       against a greedy unregulated partition 1 on every other port. ``MIN`` 0: its share
       printed. ``MIN`` = ``M`` with ``MIN_RESV`` = *r* (main 2, smallest 1): at least
       min(``M``, *r* x *NB* x ``CYCLES`` / (*L* + 30)) lines (less one) in every whole period
       and on average (guarantee 5); the greedy partition keeps lines in every period; bounded
       wait
     - both
     - passes: ``top_bw_min`` (M 36: 40.86 lines per period, 37.60 without the minimum),
       ``top_bw_min_client`` (M 20: 35.71, 33.40 without); in both the partition already
       reaches M without its minimum, so the test shows the guarantee holds, not that the
       reserve is needed for it
   * - ``top_bw_soft``
     - Partition 0 with ``MAX`` about a third of its reach: alone unregulated, hard (exactly
       ``MAX`` a period) and soft (above ``MAX``: the AR channel is otherwise idle); against a
       streaming unregulated partition 1: hard (``MAX`` a period), soft (at least ``MAX``, at
       most its unregulated share plus 5 %), partition 1's lines printed in each mode
       (guarantee 6 as far as the top level can reach it: no stimulus offers a miss in every
       AR cycle)
     - both
     - passes: ``top_bw_soft`` (hard 30.00 for 30; soft alone 92.08), ``top_bw_soft_client``
       (hard 20.00 for 20; soft alone 86.00; partition 1 keeps 78 % of its hard-mode share
       against soft mode)
   * - ``top_bw_change``
     - Under continuous traffic of a regulated and an unregulated partition: ``MAX`` lowered,
       ``BW_PERIOD`` halved (from the next period), ``SOFT`` set, ``BW_PCTRL.EN`` cleared and
       set with a new ``MAX``, ``CAP`` raised to *N* with ``MIN_RESV`` *N* - 1 and lowered to 1,
       ``BW_CTRL.EN`` cleared and set (a new period 0); each step over 21 periods (main 10):
       the count within ``MAXe`` + 1 of the periods times ``MAXe`` (the 5 % figure where
       ``MAXe`` >= 20 and 21 periods), or the partition above its ``MAX`` when it is not held
       (:doc:`bwreg`, Changes under traffic); bounded wait
     - both
     - passes: ``top_bw_change`` (lines per period of the hard steps: 60.00, 30.00, 30.00 on
       the halved period, 32.00, 31.90, 32.00, 32.00), ``top_bw_change_client`` (29.90, 15.14,
       15.00, 15.95, 16.00, 16.00, 16.05)
   * - ``top_bw_counters``
     - Counters against the monitor ``gib_tb_bw_mon``, which counts the master AR and AW
       handshakes and maps each line to its partition from the partition the slave requests
       carried and the partitions' private windows: with disjoint way masks of one way (main)
       or two (smallest) and a share of full-line write misses, ``BW_RD_LINES`` under traffic
       (between two reads) and after the drain, ``BW_WR_LINES`` after the drain,
       ``BW_HOLD_CYCLES`` of a saturated hard-mode partition against the cycles from its
       ``MAX``-th line of each period to the period's end over every period alignment the
       record allows (at most 4 cycles a period more, for the waiting flag's lag, at most 32
       less, for the refill of an MSHR after the period's last charge), 0 for an unregulated
       one, ``BW_PERIODS`` within one of the elapsed periods; writebacks of partition 0's dirty
       lines evicted by partition 1's allocations charged to partition 1; a whole-cache clean's
       writebacks in ``BW_WR_OTHER`` and no partition's (guarantee 8, Writeback accounting)
     - both
     - passes: ``top_bw_counters`` (every counter equal to the monitor's count; held cycles
       15,025 against a record of 14,962 to 15,102 over 20 periods), ``top_bw_counters_client``
       (11,934 against 12,186 to 12,326)
   * - ``top_bw_irq``
     - A saturated hard-mode partition held back most of every period: threshold 0 and
       ``CYCLES`` + 3 raise no event; a threshold of half its shortest hold sets ``HOLD[0]``
       and ``IRQ_RAW`` bit 8, ``irq`` only once ``IRQ_ENABLE`` bit 8 is set, never
       ``HOLD[1]`` (unregulated); a later run sets it again after the W1C; regulation off,
       the W1C of ``BW_HOLD_STATUS`` and ``IRQ_STATUS`` clear it and ``irq``; ``BW_STATUS``
       under traffic: ``OVER[0]`` and ``WAITING[0]`` seen, never ``OVER[1]`` or ``BELOW_MIN``
       (guarantee 9)
     - both
     - passes: ``top_bw_irq``, ``top_bw_irq_client``
   * - ``top_bw_prefetch``
     - Prefetcher on, two partitions streaming with the hint allowed and few reads
       outstanding: regulation off, both get prefetch reads (master reads of lines no slave
       request named before); ``CAP`` 1 with partition 0 regulated (``cap_pf`` always set): no
       prefetch read of partition 0 reaches memory while partition 1 still gets them, its
       demand lines ``MAX`` a period; reset ``CAP``: demand and prefetch lines together at most
       ``MAX`` + 1 in every period (:doc:`bwreg`, Prefetch drop rule; Terms)
     - both
     - passes: ``top_bw_prefetch`` (no prefetch read of the regulated partition with ``CAP`` 1,
       411 of the other; 5.17 a period with ``CAP`` 4, 20.00 lines a period for ``MAX`` 20),
       ``top_bw_prefetch_client``
   * - ``top_bw_random``
     - Random settings (period, ``CAP``, ``MIN_RESV``, per partition ``EN``, ``SOFT``,
       ``MAX``, ``MIN``) written under random traffic of every port (reads, full-line writes,
       prefetch hint, partition IDs at or above ``NUM_PARTS`` folding into range), random
       memory latency, ready and interleaving, six epochs: the hard bound of every hard-mode
       partition in every whole period of each epoch; after the drain, the counters against
       the monitor, ``BW_WR_OTHER`` 0, ``BW_PERIODS`` against the regulated intervals, bounded
       wait, every response checked
     - both
     - passes: ``top_bw_random``, ``top_bw_random_client``

The regulation tests (``dv/top/tests/gib_test_bw_*.sv``, registered in
``dv/tests/mk/dvtop_bwreg.mk``) measure at the master AR handshake, one cycle or more after
the charge that :doc:`bwreg` defines; the period alignment is known only to the window of the
APB write that set ``EN`` (a few tens of cycles), so the per-period checks accept a result when
some alignment in that window satisfies every period. The per-bank cap (guarantee 7) is not
observable at the top level; it is asserted by the bound checker of ``gib_mshr_issue``.
Figures are printed as ``FIGURE`` lines in each test's log. ``top_bw_random`` first stopped
(smallest configuration, seeds 2, 3 and 5; main, seed 1) at an assertion of the regulator's
bound checker ``gib_mem_bwreg_chk`` (class not NORM for a partition not regulated); it was the
checker (``$past`` of a signal inside a per-partition generate block reads another partition's
value in Verilator), which now keeps the previous cycle's configuration in a register.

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
     - partly: ``top_apb_errors*`` (logs, overflow, clear, interrupt), ``top_err_sat*``
       (``ERR_COUNT`` set near 0xFFFFFFFF through the testbench's error counter backdoor,
       then real memory read errors: it reaches 0xFFFFFFFF and stays there, a clear
       restarts it from 0; cover property ``c_err_count_saturated`` of
       ``gib_tb_errlog_cov``, checked by ``make coverage``)
   * - Maintenance
     - ``tb_top_maint``
     - operation x scope; range of one line, within a bank, across banks; clean and dirty
       lines; under traffic; done with error and with write; whole-cache clean of a clean
       cache (each bank at most ``sets_per_bank`` + 8 cycles) and of a dirty cache (last W
       beat at most max(``sets_per_bank``, dirty lines x ``cfg_mem_beats``) + 20 cycles
       after the command)
     - partly: every operation x scope but done with error at the top
       (``top_maint_*``); throughput measured by ``top_maint_whole``: main 264 cycles a
       bank for 256 sets (0.970 sets a cycle), 4,096 dirty lines written at 31.95 bytes a
       cycle against the W peak of 32
   * - Way shutdown and power-up
     - ``tb_top_maint``, ``tb_top_power``
     - shutdown with pending fill into the way; power-up sweep; allocation after
       power-up; all ways but one shut down
     - reached: ``top_maint_way*``, ``top_maint_race_pfway*`` (pending prefetch and demand
       fills into the way, counted by ``gib_tb_maint_cov``); with every way that is on
       disabled, ``top_maint_way_noen*``
   * - Clock gating and retention
     - ``tb_top_power``, ``tb_top_perf_power``
     - gate and ungate of every bank; each wake cause; retention enter and exit;
       prefetcher gate
     - partly: gate closing of every bank and the prefetcher, gating off, early wake on a
       read hit (``top_perf_clock_gate*``, ``top_perf_hit_latency_gated``); long-idle entry
       and exit by a read and a write (``top_retention*``, ``top_qch_traffic_ret*``); no bank
       clock edge in retention or the wake time (probe counters, checked); wake by a
       maintenance request (range clean of one line in each gated bank, whole-cache clean of
       a gated cache: the bank clock runs, the command completes) and by a prefetch flit
       (probe ``gib_tb_wake_probe``: prefetch flits sent to a bank with its clock gated,
       required non-zero) in ``top_pwr_wake*``; cover properties ``c_maint_wake``
       (``gib_tb_wake_cov``: a maintenance request to a bank whose gate is closed) and
       ``c_prefetch_wake`` (``gib_tb_wake_probe``), checked by ``make coverage``
   * - Q-channel
     - ``tb_top_power``
     - every state and legal transition; accept clean and dirty, each ``q_clean_first``
       value; deny with a pending request; reset in Q_STOPPED and in Q_RUN
     - partly: Q_RUN, Q_REQUEST, Q_STOPPED, Q_EXIT, Q_DENIED, Q_CONTINUE reached with the
       LPI rules checked by the agent; accept clean and dirty with both policies; deny with
       a pending request (``top_perf_qaccept*``, ``top_qch_deny*``, ``top_qch_traffic*``,
       ``top_qch_race*``); reset in Q_STOPPED (``top_tieoff*``); reset in Q_REQUEST and in
       Q_EXIT and reset with QREQn held low (``top_qch_reset*``, cover counters required
       non-zero; cover properties ``c_reset_in_request`` and ``c_reset_in_exit`` of
       ``gib_tb_qch_cov``, checked by ``make coverage``). Q_EXIT back to Q_STOPPED: only a
       requester breaking the LPI rules reaches it; ``top_qch_exit_abort*`` plays that
       requester (the checker's environment rule on a QREQn fall turned off by
       ``+qch_lpi_fault``), cover property ``c_exit_to_stopped``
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
     - partly: during fills and writebacks (``top_reset*``, ``top_system*``: at random points
       under traffic), during a quiesce and its exit (``top_qch_reset*``); during a
       maintenance operation planned

Way lockdown and cache-as-RAM
-----------------------------

Top-level tests of the Way lockdown and cache-as-RAM chapter (``dv/tests/mk/dvtop_lock.mk``;
the dirty-line recount tests ``top_recount_*`` in ``dv/tests/mk/dvtop_recount.mk``;
testbench ``tb_gib_l2c``, each in both configurations: ``top_<name>`` in the main one,
``top_<name>_client`` in the smallest). Expected values come from the reference model
and its lockdown model ``gib_ref_lock`` (``dv/model/``), written from the chapter: lock mask,
windows, zero-fill (a window byte no write touched reads zero, except in a line installed
from memory before its window was enabled, which keeps memory's bytes), no free locked way (SLVERR,
data zero, nothing written), no memory read or write of a line of an active window, release
keeping the lines (their zero bytes become part of the image) or discarding them (memory's
image adopted), the refusal rules of ``LOCK_WAYS`` and of way shutdown. The memory model
refuses every access on request (any AR or AW fails the test) and watches lines (a read of a
watched line fails the test; ``watch_reads`` counts them). The install way of every line is
observed by the bank probe ``gib_tb_maint_cov`` and checked against the lock mask; the probe
``gib_tb_lock_probe`` counts zero-fills and no-way errors at D2 of every bank. The lockdown
registers' reset values, access types and write rules are also in ``top_apb_regs*``; the
register block's unit tests (``regs_*``) map them at their reset values only. One deliberate
fault was run by hand on a copy of the RTL (ordinary allocation ignoring the lock mask, with
the bound checker ``gib_lock_chk`` left out): ``top_lock_survive_client`` failed on memory reads
of watched locked lines. It is not in the mutant tables (``make mutants``).

Not covered by a top-level test yet: atomics and exclusives on window lines (zero-fill of an
atomic's line, ``EXOKAY`` of an exclusive read), a lockdown fill with no lockdown way left
(falls back to ordinary allocation), a prefetch of a window address (dropped at T3; the
prefetcher is off during the boot flow), a tag parity error in a window line (a limitation of
the chapter), ``LOCK_WAYS`` written during a way shutdown (a limitation of the chapter).

.. list-table::
   :header-rows: 1
   :widths: 18 50 22 10

   * - Test
     - Checks
     - Premise and cover counters
     - Status
   * - ``top_lock_boot``
     - Boot flow with the memory refusing every access: two ways locked, a stack window
       and a data window of one way's capacity each (every set of every bank holds one
       line of each); first access of every line a read (zero), narrow, full or partial
       write, then random bursts from every port; no memory access, no lock error
       (``LOCK_STATUS``, ``LOCK_ERR_COUNT``, IRQ bit 7); installs in locked ways; a
       ``LOCK_WAYS`` write removing a way refused while the windows are active. DRAM up:
       data window released keeping its lines, stack window discarding them (``BUSY``,
       no memory access); a range clean writes each data line once and memory holds the
       model's image of every byte; a second clean writes nothing; stack lines never
       written and read memory afterwards; ``LOCK_WAYS`` 0 accepted, data lines still hit
     - every set holds exactly one line of each window (checked); zero-fills at the banks
       (probe ``gib_tb_lock_probe``) equal the window lines, no no-way error; memory reads
       and writes 0 before DRAM is up
     - passes: ``top_lock_boot``, ``top_lock_boot_client``
   * - ``top_lock_survive``
     - Lockdown fill by partition (read misses, full-line writes) and by fill window
       (read misses, partial writes) of K/2 lines of every set each (K locked ways: a
       quarter of the ways in the main configuration, half in the smallest); installs in
       locked ways; one memory read per read miss, none per full-line write. Then, with the
       locked lines watched, thrashing traffic of random partitions over four times the
       capacity (main configuration: line bursts in a quarter of the sets) with the
       prefetcher on, interleaved with accesses to the locked lines: no
       memory read and no writeback of a locked line. Clean of locked dirty lines (each
       written, kept), invalidate without ``INCL_LOCKED`` (``LOCKED``, ``MAINT_LOCKED``,
       IRQ bit 7, lines kept), clean-invalidate with ``INCL_LOCKED`` (written back and
       removed)
     - every set holds K/2 lines of each region (checked); the thrashing made at least as
       many memory reads of lines of its sets as those sets have unlocked lines (checked;
       printed as a multiple of that capacity: 1.78 in the main configuration, 13.75 in the
       smallest)
     - passes: ``top_lock_survive``, ``top_lock_survive_client``
   * - ``top_lock_fetch``
     - Fetch and lock by range (``MAINT_CMD.OP`` 3) of one line of every set, with lines
       dirty or clean in ordinary ways or not cached: installs in locked ways; one memory
       read per line; dirty lines written back once first; a second fetch and lock of the
       range makes no memory access; a second range takes the other locked way; the
       locked lines survive thrashing with no memory read; OP 3 with another ``KIND``
       answers PSLVERR; a fetch and lock in an active window completes with ``LOCKED``
       and no memory read; a fetch and lock whose memory read fails completes with
       ``LOCKED``, logs ``ERR_MEM_READ`` and installs nothing
     - every set holds one line of each range (checked)
     - passes: ``top_lock_fetch``, ``top_lock_fetch_client``
   * - ``top_lock_errors``
     - No free locked way (every bank): read SLVERR on every beat with data zero, write
       SLVERR and nothing written; ``LOCK_ERR_INFO``/``ADDR``/``COUNT`` (first event,
       overflow, count, clear), ``LOCK_STATUS.NOWAY``, ``IRQ_RAW`` bit 7 and the irq pin;
       generic logs untouched; zero-fill and no-way accesses counted as misses, a hit as a
       hit. Uncorrectable word in a window line: SLVERR on its 128-bit
       granule, ``ERR_ECC_UNCORR`` (bank, locked way, word, syndrome), poisoned, a
       partial write into it SLVERR, a whole-word write clears it; correctable word:
       corrected, logged once, never written to memory. Invalidate without and
       clean-invalidate with ``INCL_LOCKED`` of window lines: ``LOCKED``, lines kept; clean
       writes nothing; invalidate with ``INCL_LOCKED`` discards (zero-fill again). Way
       shutdown of the locked way and of the last unlocked way on: refused (``ERROR``,
       ``LOCKED``, ``SHUT_REFUSED``, IRQ bit 7); a ``LOCK_WAYS`` write covering every way
       with the others off refused. Memory refuses every access throughout
     - no-way errors at the banks (probe ``gib_tb_lock_probe``) equal the model's
       predicted ones; zero-fills, no-way events and checked no-way beats non-zero
     - passes: ``top_lock_errors``, ``top_lock_errors_client``
   * - ``top_lock_qch``
     - Q-channel with window lines and locked dirty lines: retention policy accepted, no
       memory write, lines kept (no memory read after the exit); clean-first policy with
       a window active denied (``QDENY``), nothing written; after a release keeping the
       lines, a clean-first quiesce writes every dirty line once, memory holds the image,
       the lines stay valid
     - -
     - passes: ``top_lock_qch``, ``top_lock_qch_client``
   * - ``top_lock_clean_recount``
     - Whole-cache clean with a window holding 64 dirty lines (one 8-byte write each):
       no window line written, ``PWR_STATUS.CLEAN`` 0 for every bank holding one (bank from
       the test's own copy of the bank hash) after the writes and after the clean; after a
       release keeping the lines, a clean-first quiesce writes each line once with its image
       (zeros but the written bytes), every write response given, before QACCEPTn falls;
       the lines hit after the exit. Second case: an ordinary dirty line beside the window
       lines is written by the clean, the window lines only by the quiesce
     - -
     - passes: ``top_lock_clean_recount``, ``top_lock_clean_recount_client``
   * - ``top_lock_maint_clean``
     - The Maintenance table of :doc:`lockdown` walked: clean, invalidate and
       clean-invalidate, ``INCL_LOCKED`` 0 and 1, by range over the window, by set and way
       and for the whole cache (18 cases, each from an empty cache), with window lines
       (written and zero-filled by a read), locked dirty lines and ordinary dirty lines;
       after each command the lines written back (once, with their data) and none other,
       ``MAINT_STATUS`` (``WROTE``, ``LOCKED``), ``LOCK_STATUS.MAINT_LOCKED`` and
       ``PWR_STATUS.CLEAN`` per bank against the test's own tracker of dirty lines; after
       a release keeping the lines, a clean-first quiesce writes every line the tracker
       holds dirty before QACCEPTn falls
     - -
     - passes: ``top_lock_maint_clean``, ``top_lock_maint_clean_client``
   * - ``top_qret_lock_deny``
     - Clean-first quiesce requests from long-idle retention (:doc:`power`, Long idle,
       Quiesce sequence; :doc:`lockdown`, Q-channel and locked dirty lines), at the APB
       registers, the Q-channel pins and the memory port only. Case 1: way 0 locked, 64
       lines fetched and locked (installed clean), window 0 over them, retention (idle 100,
       wake 16): a request from run and one from retention with every bank retained and
       clean are both denied, ``QACCEPTn`` never low, ``PWR_STATUS`` Q_DENIED with no bank
       retained while denied, and a window read after each hits with the fetched data.
       Case 2, after case 1 with the window released (``CAR_CTRL(0)`` = 0): from retention
       with every bank clean the request is accepted within 64 cycles with no memory write;
       with one released line written before retention it is accepted with that line in
       memory, its write response given and every bank clean at ``QACCEPTn`` low, and the
       line still hits after the exit. Every wait bounded in cycles
     - every bank retained (``PWR_STATUS.RETAIN``) and clean before each request from
       retention, the window active (``LOCK_STATUS.CAR_ACTIVE``); the fetched lines read
       memory once each (checked)
     - passes: ``top_qret_lock_deny``, ``top_qret_lock_deny_client`` (denied 23 cycles after
       ``QREQn`` from retention, 5 from run; accepted 5 cycles after ``QREQn`` from a clean
       retained cache, 301 and 109 with the dirty line's clean)
   * - ``top_recount_parity``
     - A tag parity error (one bit, a clean ordinary line) makes its bank's count suspect
       (logged, ``CLEAN`` low with no dirty line); a whole-cache clean with a window active
       writes every ordinary dirty line once and no window line, and leaves ``CLEAN`` 0
       for the suspect bank and the banks holding window lines (1 for a bank with neither,
       main configuration); after the release (kept lines) a second clean writes every
       window line once and every bank reads clean; a clean-first quiesce is then accepted
       with no memory write
     - -
     - passes: ``top_recount_parity``, ``top_recount_parity_client``
   * - ``top_recount_release``
     - A window released (kept lines) while a whole-cache clean runs (write responses
       held, so the sweep is checked to be part-way in every bank): window lines of sets
       swept before the release stay dirty, those of sets swept well after it are cleaned
       (from the memory's writes); ``CLEAN`` 0 exactly in the banks with a line left
       dirty; a clean-first quiesce writes each remaining line once before QACCEPTn falls.
       A window enabled part-way through a whole-cache clean, with writes into it in sets
       the sweep has not reached: no window line written, ``CLEAN`` 0 in every bank, the
       quiesce after the release writes each line once
     - the sweep is part-way in every bank at the release and at the enable (checked)
     - passes: ``top_recount_release``, ``top_recount_release_client``
   * - ``top_dirty_win_mid``
     - A window released (kept lines), then, in a second phase, enabled, while a
       whole-cache clean runs, with a dirty ordinary line and a dirty locked line in every
       set: ``PWR_STATUS.CLEAN`` 0 exactly in the banks holding a line not written back, 1
       in the others; a clean-first quiesce after the release accepted with every line in
       memory at QACCEPTn low (``dv/tests/mk/dvtop_dirty.mk``)
     - the register write lands while the clean runs (``MAINT_STATUS.BUSY``); each phase
       leaves a window line dirty and writes one back (checked)
     - passes: ``top_dirty_win_mid``, ``top_dirty_win_mid_client``
   * - ``top_dirty_qclean_win``
     - A window enabled and released again while a clean-first quiesce runs its clean:
       the request is denied (:doc:`power`, Quiesce sequence), or, if accepted, every line
       is in memory at QACCEPTn low; after the exit, ``CLEAN`` 0 in every bank holding a
       line not written back
     - both register writes complete while the request is pending (checked)
     - passes: ``top_dirty_qclean_win``, ``top_dirty_qclean_win_client`` (denied)

Write-back batching and DRAM self-refresh
-----------------------------------------

Top-level tests of the Write-back batching and DRAM self-refresh chapter (:doc:`wbatch`;
``dv/tests/mk/dvtop_wbatch.mk``, testbench ``tb_gib_l2c``, each in both configurations:
``top_<name>`` in the main one, ``top_<name>_client`` in the smallest). The memory model's
self-refresh (``dv/agents/gib_mem_sr.sv``, on the model's ``sr_active`` output tied to
``mem_sr_active``; off unless a test or ``+mem_sr=1`` enables it) keeps the controller rules
C1 to C3 with an idle time and an exit latency, counts entries, exits and the cycles with
``mem_sr_active`` high, and fails the test on an AR, AW or W valid while ``mem_sr_allow`` or
``mem_sr_active`` is high (in that cycle or the one before) and on ``mem_sr_allow`` high while
a transfer is outstanding. Expected values come from the chapter, the reference model and the
tests' own counting on the master port (``gib_tb_wb_mon``: every memory write and read with
its cycles); the probe ``gib_tb_wbatch_probe`` (bound to every ``gib_tag_pipe``) counts the
T4 replays for a full victim buffer (also while the model is in self-refresh), for a line in
the victim buffer, and the dirty evictions. The design's counters are checked against these
counts, never used as expected values. Victims are made by a full-line write miss to a set
filled with dirty lines (no memory access, so nothing else wakes DRAM), one per set; the
victim is the set's first-written line, confirmed by the memory's writes.

Not covered by a top-level test: a held victim served from the buffer (the chapter keeps the
replay rule, a known issue of the feature); the Level trigger against a victim buffer that is
full of held victims when the level equals *V* (the smallest configuration's reset level) with
a miss replaying on it; eager write-back with way lockdown or regulation active; batching under
the full-system random test.
The held count is tested against a way shutdown's writebacks only: a maintenance clean or
clean-invalidate (every scope) cannot queue a writeback while the batch state is ``HOLD``, since
its drain request is raised from the command's first ``RUN`` cycle, before its first step is
presented, and keeps the state out of ``HOLD`` until it completes (Batching, Maintenance
cleans). Not tested: the clean-invalidate that a fetch and lock makes of a dirty line in an
unlocked way (Way lockdown and cache-as-RAM chapter, Fetch and lock by range), also a
maintenance writeback with no drain request.

.. list-table::
   :header-rows: 1
   :widths: 18 50 22 10

   * - Test
     - Checks
     - Premise and cover counters
     - Status
   * - ``top_perf_wbatch``
     - The chapter's figures on the bursty workload (``dv/tests/cases/gib_wbatch_bursty.svh``:
       active bursts of reads, full-line and partial writes over a footprint one and a half
       times the ways of its sets, idle periods of sparse full-line write misses that evict
       dirty lines), run with ``WB_CTRL`` = ``SR_EN`` and, after a reset, with ``SR_EN`` and
       ``BATCH_EN`` (reset level and hold time), same stimulus and model settings: exits with
       batching on at most half those off; residency higher; no fill waited on the victim
       buffer (``RREADY`` never low with ``RVALID`` at the memory; no replay for a full victim
       buffer while the model is in self-refresh; ``WB_FULL_CYCLES`` 0 with batching on);
       ``WB_SR_ENTRIES``, ``WB_SR_CYCLES``, ``WB_ALLOW_CYCLES`` against the model; every read
       against the reference model; after each run a whole-cache clean and the memory image
     - self-refresh entries and dirty evictions non-zero in both runs, victims held with
       batching on, none with it off
     - fails (known failing): ``top_perf_wbatch`` (exits 40 to 6, residency 97,550 to
       105,544 cycles, ``WB_FULL_CYCLES`` 0: the chapter's figures met; replays for a full
       victim buffer in self-refresh or its exit 6 without batching, 19 with it),
       ``top_perf_wbatch_client`` (exits 61 to 23, residency 92,587 to 101,458;
       ``WB_FULL_CYCLES`` 37, replays 20 and 24)
   * - ``top_wbatch_hold``
     - Hold-time trigger: level *V*, ``WB_HOLD`` = 3,000; the held victim's writeback AW
       no earlier than hold time + exit latency after the evicting write, no later than that
       + 40 cycles after its B; one exit; ``WB_DRAIN_HOLD`` 1, ``WB_HELD`` 1. ``WB_HOLD`` 0: a
       held victim stays 24,000 cycles with no write and no exit until ``BATCH_EN`` is cleared
       (``WB_DRAIN_FORCED`` 1)
     - the sets' fill made no memory access
     - passes: ``top_wbatch_hold`` (AW 3,121 cycles after the eviction, window from 3,100),
       ``top_wbatch_hold_client`` (3,125)
   * - ``top_wbatch_level``
     - Level trigger: level *K* (main 4, smallest 2), no hold limit: a victim in another bank
       and *K* - 1 in bank 0 stay held (no write, no exit) over three idle times each; the
       *K*-th drains all *K* + 1 in one wake, back to back (AW handshakes at most
       ``cfg_mem_beats`` + 2 cycles apart); ``WB_DRAIN_LEVEL`` 1, ``WB_HELD`` *K* + 1
     - as above
     - passes: ``top_wbatch_level`` (5 writebacks within 12 cycles),
       ``top_wbatch_level_client`` (3 within 16)
   * - ``top_wbatch_read``
     - Read trigger: two held victims in two banks stay 5,000 cycles; a read miss wakes DRAM:
       one exit, both written back in that wake; ``WB_DRAIN_READ`` 1
     - as above
     - passes: ``top_wbatch_read``, ``top_wbatch_read_client``
   * - ``top_wbatch_probe``
     - Held victims probed by lookups: a line read of held X and a partial write of held Y;
       the read returns the bytes written (model); memory reads X and Y only after their
       writebacks' B; the write drains the batch as a Read trigger (``WB_DRAIN_READ`` 1);
       the lookups complete within exit latency + 400 cycles
     - replays for a line in the victim buffer non-zero
     - passes: ``top_wbatch_probe`` (both lookups done 201 cycles after issue),
       ``top_wbatch_probe_client`` (223)
   * - ``top_wbatch_serve``
     - Reads of held victims served from the buffer (memory in self-refresh, two victims
       held): a line read, a line read with the allocate hint clear, a narrow read and a
       single-beat read, one at a time, each at most the read-hit target + 2 (12) cycles from
       AR to the first R beat; then every port reads both lines at once (within 200 cycles);
       every read against the model; no self-refresh exit, no memory read or write, no replay
       for a line in the victim buffer, no drain, ``WB_HELD`` 2, ``WB_STATUS.HELD`` 2; then
       writes to both lines drain the batch (``WB_DRAIN_READ`` 1) and memory reads each line
       only after its writeback's B; read-back, whole-cache clean, memory image
     - the writes meet the held victims (replays for a line in the victim buffer non-zero)
     - passes: ``top_wbatch_serve`` (12 cycles; 12 reads from 6 ports in 30 cycles),
       ``top_wbatch_serve_client`` (12; 4 reads in 30)
   * - ``top_wbatch_reset``
     - Reset with two victims held and the memory in self-refresh (exit latency 400): the
       memory leaves (allow low in reset); reads issued at once after reset wait for
       ``mem_sr_active`` low and return memory's bytes (the model adopts the image: held
       victims are lost like any dirty line); no later writeback of the lost victims;
       ``WB_CTRL``, ``WB_STATUS`` 0; random traffic with batching on, a second reset under
       it, grouped traffic with idle gaps, read-back of every touched line, memory image
     - ``WB_STATUS`` shows both victims held in self-refresh before the reset
     - passes: ``top_wbatch_reset``, ``top_wbatch_reset_client``
   * - ``top_wbatch_qch``
     - Quiesce with victims held in self-refresh, retain-dirty then clean-first policy:
       ``QACCEPTn`` only after the B of every held victim, each written once with the model's
       bytes, ``WB_DRAIN_FORCED`` 1, the stopped state (with clean-first: every bank clean and
       the memory image equal to the model's on every touched line); back to ``Q_RUN``
     - victims held in self-refresh before ``QREQn`` (checked)
     - passes: ``top_wbatch_qch`` (``QACCEPTn`` 140 and 659 cycles after ``QREQn`` with
       three victims held), ``top_wbatch_qch_client`` (150 and 420)
   * - ``top_wbatch_memerr``
     - SLVERR on one writeback of a batch: ``ERR_MEM_WRITE`` (bank, line address, count 1),
       ``IRQ_RAW``/``IRQ_STATUS`` bit 5 and the pin; the other held victims written once with
       the model's bytes; a second batch with SLVERR and DECERR: count 3, ``OVERFLOW``, first
       event kept; W1C lowers the pin; ``ERR_CLEAR``; no requester sees an error
     - no writeback before the drain (checked)
     - passes: ``top_wbatch_memerr``, ``top_wbatch_memerr_client``
   * - ``top_wbatch_eager``
     - Eager write-back while DRAM is awake (background read misses, read latency 300),
       ``EAGER_INTERVAL`` 200, against the same stimulus with eager off: one line per missed
       set cleaned before the next miss and not written again; cleans of a bank at least the
       interval apart (less the writeback path's queue) and all within 4 intervals + 1,000
       cycles; no dirty eviction at the next misses (four with eager off); the test's count
       of cleans (memory writes minus the probe's dirty evictions) equals
       ``WB_EAGER_CLEANS``; none with eager off
     - four dirty evictions in the first round (checked)
     - passes: ``top_wbatch_eager``, ``top_wbatch_eager_client`` (closest cleans 200
       cycles apart)
   * - ``top_wbatch_regs``
     - Reset values, write masks, PSLVERR on RO, partial and misaligned accesses,
       ``IRQ_ENABLE`` bit 9 reset 0, ``mem_sr_allow`` low with ``WB_CTRL`` 0; ``WB_STATUS``
       with victims held in self-refresh; one drain by each of Read, Level, Hold time and two
       Forced (``BATCH_EN`` cleared, a maintenance clean): the drain counters, ``WB_HELD``,
       ``WB_SR_ENTRIES``, ``WB_SR_CYCLES``, ``WB_ALLOW_CYCLES`` against the test's and the
       model's counts; ``CLEAR``; wake event (``WB_WAKE_LIMIT`` 100 against an exit latency of
       400: ``IRQ_RAW`` bit 9, the pin only when enabled, W1C; limit 1,000: none);
       ``BATCH_EN`` alone: a victim held with ``mem_sr_allow`` low, drained by a read miss
       with DRAM awake; ``SR_EN`` set over a held victim lets the memory enter
     - five self-refresh entries at least (checked)
     - passes: ``top_wbatch_regs``, ``top_wbatch_regs_client``
   * - ``top_wbpwr_clean_held``
     - A victim held in self-refresh (``SR_EN`` and ``BATCH_EN``, ``LEVEL`` *V*, no hold
       limit, partition 0 on way 0 only, the set's other line invalidated by range) against a
       whole-cache clean (``_clean_inval_held``: clean-invalidate; ``_range_clean_held``,
       ``_range_inval_held``: the same by range over the held line): DONE, and the line's
       writeback complete when DONE is seen, memory holding it as the model has it, written
       once, one exit, one drain, ``WB_STATUS.HELD`` 0 (``dv/tests/mk/dvtop_wbpwr.mk``)
     - the victim held (``WB_STATUS``), no memory write before the clean (checked)
     - pass in both configurations
   * - ``top_wbatch_held_shutdown``
     - Held count against a way shutdown (``dv/tests/mk/dvtop_vbheld.mk``): dirty lines in
       the last way (four per bank, written before ``HOLD``), ``SR_EN`` and ``BATCH_EN``, the
       memory in self-refresh with ``WB_STATUS`` ALLOW, ACTIVE, HOLD, HELD 0; the shutdown of
       that way queues its clean-invalidate writebacks in ``HOLD``: DONE, WROTE,
       ``WAY_OFF``; every dirty line written once with the model's bytes; ``WB_HELD`` and
       every ``WB_DRAIN_*`` unchanged (a maintenance writeback is not holdable, a change to
       ``PASS`` with nothing held is not a drain); ``WB_STATUS.HELD`` 0 at every APB read
       (three per ``MAINT_STATUS`` read) and in every cycle (probe ``gib_tb_vbheld_probe``
       on the register's read value)
     - the batch state left ``HOLD`` during the shutdown (probe)
     - passes in both
   * - ``top_wbatch_held_shutdown_mix``
     - The same with one holdable victim held first (a full-line write miss evicting a dirty
       line of way 0 in ``HOLD``: ``WB_STATUS`` HOLD, HELD 1, ``WB_HELD`` +1, no drain, no
       memory write): exactly one drain, by the Forced trigger (``WB_DRAIN_FORCED`` +1, the
       other drain counters +0), ``WB_HELD`` +1 in all, ``HELD`` at most 1 at every APB read
       and every cycle; the held victim written once after the shutdown started
     - the probe saw the victim held
     - passes in both

Cover points (``gib_tb_wbatch_cov`` bound to ``gib_mem_sr``; checked by ``make coverage``
from ``dv/coverage/cover_points.txt``): a drain by each trigger as the chapter counts it
(``BATCH_EN`` off, quiesce flush, maintenance clean or writeback, level, hold time, read miss, lookup
of a held victim), with the memory in self-refresh and awake, of one and of several held
victims; self-refresh allowed with and without held victims; a reset on victims held in
self-refresh; an eager clean.

Snoop filter and coherent ports
-------------------------------

Top-level tests of the Snoop filter and coherent ports chapter (:doc:`snoop`;
``dv/tests/mk/dvtop_snoop_dv.mk``, testbench ``tb_gib_l2c``, each in both configurations:
``top_<name>`` in the main one with seed 1, ``top_<name>_client`` in the smallest with seed
2). Every coherent port is driven by its L1 model (``gib_ace_l1``: a small write-back cache
with the ACE states, a write-back buffer that answers snoops of lines being evicted, knobs for
snoop answer delays, RACK delays, silent evictions, the ``ARSNOOP`` of a load's ReadShared
and acceptance of an error answer to a fill, and injection of ``CRRESP.Error``, ``CDPOISON``
and held snoop answers), except in ``top_track_rack_err``, ``top_snoop_en_change`` and ``top_refetch_partial_wb``,
whose port 0 the test drives itself, and ``top_refetch_excl_armed``, whose port 0 is its AXI
agent;
the first non-coherent port plays DMA. ``top_track_vb``, ``top_track_err`` and
``top_track_car`` are registered in ``dv/tests/mk/dvtop_track.mk``, the refetch tests after
them in ``dv/tests/mk/dvtop_refetch.mk``, ``top_track_rack_err``, ``top_excl_tag_parity``
and ``top_snoop_tag_parity_held`` in ``dv/tests/mk/dvtop_parity.mk``, ``top_snoop_qch_inflight``,
``top_snoop_cg_inflight`` and ``top_snoop_en_change`` in ``dv/tests/mk/dvtop_snqch.mk``, the
snoop error tests of the last four rows in ``dv/tests/mk/dvtop_snperr.mk``. Expected values
come from the chapter, the coherence checker's golden image (every L1 load and every read of
another port) and the tests' own line images: each directed case writes known bytes into the
L1 or through DMA and compares the read-back bytewise. The snoop counters are checked
against the tests' own counts and the L1 models' (snoops received, dirty data passed), never
used as expected values. In the smallest configuration (one coherent port) the races that
need two coherent agents use the coherent port and the DMA port.

Not covered by a top-level test: a directory entry with bad parity met with every
``SNP_CTRL.EN`` bit clear (a back-invalidation without targets) or as a miss's victim; two
error events of one kind in one bank at once (one pending slot per kind); ``SNP_ERR_COUNT``
reaching 0xFFFFFFFF by events alone, out of reach of simulation time (``top_snoop_err_sat``
sets it near the maximum through a testbench backdoor, then counts real events). Not defined
by the chapter, so not tested: ``SNP_CTRL.EN`` of a port changed while the port holds lines or
has a read waiting for its RACK, which the Registers rule forbids (a bit changes only after a
whole-cache clean-invalidate): the chapter says no snoop is ever sent to a port whose enable
is clear, but not what becomes of the directory entries that still name the port (kept or
dropped), how a request whose snoop would target it completes, nor what the L1 with those
lines then sees. The chapter's figures
(``top_snoop_hit_latency``, ``top_snoop_random``) and the back-invalidation test under random
eviction pressure (``top_snoop_backinv``) are the L1 model's tests
(``dv/tests/mk/dvtop_snoop.mk``), not listed here.

.. list-table::
   :header-rows: 1
   :widths: 18 50 22 10

   * - Test
     - Checks
     - Premise and cover counters
     - Status
   * - ``top_snoop_regs``
     - Reset values of 0x500 to 0x524 and of ``IRQ_ENABLE`` and ``IRQ_RAW`` bit 10; the write
       masks (``SNP_CTRL.EN`` one bit per coherent port, ``SNP_TIMEOUT`` 16 bits); PSLVERR on
       writes to the RO registers, partial writes, misaligned accesses and every offset of
       0x528 to 0x5FC, with no effect; with every enable clear nothing counts; with port 0
       enabled every DMA read and write hit of an unheld line counts in ``SNP_FILTERED`` alone;
       with the L1s: a line store counts as filtered, a DMA read of the dirty line moves
       ``SNP_SENT`` and ``SNP_DIRTY`` by one, a second read of the shared line is filtered;
       ``CRRESP.Error``: log (VALID, KIND, PORT, line), count, ``IRQ_RAW`` bit 10, the pin only
       with ``IRQ_ENABLE`` bit 10, W1C of ``IRQ_STATUS``; a second error keeps the first in the
       log; a write of 0 to VALID keeps it, of 1 clears it; the next error is logged
     - premise: the model of the register map (``gib_ref_regs``) and ``top_apb_regs`` include
       the block
     - passes in both
   * - ``top_snoop_wb_race``
     - Over 48 offsets of a window of cycles, on a fresh line each: the L1 of port 0 holds the
       line UniqueDirty with known bytes and writes it back while a DMA write (and, with a
       second coherent port, on alternate offsets, a store of that port's L1) makes the cache
       snoop it; the L1 ends Invalid; the read-back is the known bytes with the trigger's over
       them (a stale WriteBack would lose the DMA's bytes); a later DMA write sends port 0 no
       snoop; ``SNP_SENT`` and ``SNP_DIRTY`` equal the L1s' counts
     - both orders happen (snoops answered from the write-back buffer, WriteBacks serialised
       first: counted, checked); ``snoop_wb_cross``
     - passes in both
   * - ``top_snoop_evict_race``
     - The same with an Evict of a SharedClean line (no silent evictions)
     - both orders; ``snoop_evict_cross``
     - passes in both
   * - ``top_snoop_dma``
     - Per bank, twice: a DMA partial write to a line UniqueDirty in L1 0 (one CleanInvalid,
       dirty data merged under the DMA's bytes, bytewise; the L1 Invalid; a second write sends
       no snoop); a DMA read of a UniqueDirty line (one ReadClean, the L1's bytes, the L1
       keeps SharedClean; a second read sends no snoop; a write invalidates the shared copy);
       a DMA read of a SharedClean line needs no snoop; a DMA read during a grant whose RACK
       the L1 delays returns the line before or after the store, never a mix; counters per
       step
     - ``snoop_dirty_data``, ``snoop_grant_wait``
     - passes in both
   * - ``top_snoop_timeout``, ``top_snoop_cr_poison``
     - ``SNP_TIMEOUT`` = 200 and a held snoop answer: the DMA read answered SLVERR on every
       beat with data zero, not before 200 cycles; log KIND timeout, PORT 0, the line; count;
       ``IRQ_RAW`` bit 10, the pin under ``IRQ_ENABLE`` bit 10, W1C; a read issued while the
       answer is held waits; after the late answer it returns the L1's bytes, the L1 keeps
       SharedClean, the line is written and read again. ``CRRESP.Error`` on a CleanInvalid:
       logged, the L1's data used, the port removed. ``CDPOISON`` on one word: the beats of
       its 128-bit response answer SLVERR on this and a later read, the other beats the L1's
       bytes; logged; a write of the whole word clears it. ``top_snoop_cr_poison`` runs the
       last two cases alone (``+case=cr_poison``)
     - ``snoop_timeout``, CR error and poison events
     - passes in both
   * - ``top_snoop_maint_backinv``
     - A clean and a clean-invalidate by address of a line UniqueDirty in L1 0: one
       back-invalidation, snoop and dirty response each; the L1 Invalid; one memory write of
       the line; the read-back without a snoop. Every way of a set filled by L1 stores: a DMA
       miss back-invalidates exactly one held line (written to memory), a second DMA miss
       takes the way with the empty directory entry (no back-invalidation); every line reads
       back as stored
     - ``snoop_backinv``
     - passes in both
   * - ``top_excl_coh_write``, ``top_excl_coh_read``
     - ``dv/tests/mk/dvtop_excl.mk``. Per bank: L1 0 holds the line SharedClean; the DMA
       port's exclusive read and write of 8 bytes answer EXOKAY; L1 0 is then Invalid (one
       CleanInvalid) and its next load returns the new bytes. L1 0 holds a line UniqueDirty
       after a one-byte store; the DMA port's exclusive read returns the store (EXOKAY), its
       exclusive write answers EXOKAY and L1 0 then loads the written bytes
     - exclusive monitor model, the tests' line images
     - pass in both configurations
   * - ``top_excl_l1_store_dirty``, ``top_excl_l1_store_upgrade``, ``top_excl_l1_store_wb``,
       ``top_excl_l1_store_clean``
     - ``dv/tests/mk/dvtop_excl.mk``. Per bank, between the DMA port's exclusive read and
       its exclusive write of 8 bytes, L1 0 stores those bytes: after a ReadUnique, kept
       dirty (the write's CleanInvalid brings the data in); after a CleanUnique from
       SharedClean held before the exclusive read; after a ReadUnique, then written back
       (WriteBack, B OKAY; no snoop). The exclusive write answers OKAY; a plain read, a line
       read and L1 0's load return the L1's bytes, none of the write's. Control: L1 0 takes
       the line with a ReadUnique and stores nothing: EXOKAY, the bytes written
     - exclusive monitor model, the tests' line images
     - pass in both; the first two answer EXOKAY over the L1's store when the
       update pass does not disarm
   * - ``top_excl_atomic_rack``
     - Port 0 coherent, its L1 pulsing RACK after each read and none after atomics: twelve
       AtomicLoad ADD of 8 bytes, shareable and non-shareable alternately, complete with the
       old values of ``gib_ref_atomic``; a later load completes
     - ``gib_ref_atomic``, the test's line image
     - passes in both configurations
   * - ``top_track_vb``
     - A dirty line in the victim buffer, its writeback's B held 3,000 cycles by the memory
       model: ReadUnique, store at byte 40 and WriteBack of L1 0, then a DMA read returns the
       stored bytes; ReadShared, then a DMA write sends L1 0 one CleanInvalid and the L1
       reloads the new bytes; after a clean-invalidate by range, ReadNotSharedDirty, then a
       ReadUnique of L1 1 (main) or a DMA write (smallest) sends L1 0 one CleanInvalid; the
       coherence checker's inclusion and unique checks every cycle
     - premise: the memory model's write latency holds the B
     - passes in both
   * - ``top_track_err``
     - Every memory read of a line answers SLVERR: ReadShared of L1 0 answered within 2,000
       cycles, SLVERR on every R beat, exactly one memory read (the read is its fetch's one
       target); a later DMA read misses (a new memory read, SLVERR); a later DMA write sends
       no snoop (SLVERR on B)
     - premise: memory error range, the model's persistent error
     - passes in both
   * - ``top_track_car``
     - ``LOCK_WAYS`` = 1, window 0 at 0x50000000 (4 KiB) active: ReadShared of L1 0 of the
       window's first line reads zero with no memory read; a DMA write of 8 bytes sends L1 0
       one CleanInvalid before its B, the L1 is Invalid and reloads the written bytes; the
       directory marks the L1's copy every cycle
     - premise: the lockdown model (``gib_ref_lock``)
     - passes in both
   * - ``top_refetch_track_ue``
     - ``dv/tests/mk/dvtop_refetch.mk``. A line resident and clean after a DMA read, no
       holder, two data bits of one word of the cache's copy flipped (error injector): a
       ReadShared, a ReadNotSharedDirty and a ReadUnique (L1 0, 1 and 2; L1 0 alone in the
       smallest configuration), each on its own line, answered within 2,000 cycles, every R
       beat OKAY, with the memory data, the line read from memory again, the uncorrectable
       log (bank, way, word, line) and count; then a DMA write of 8 bytes sends that L1 exactly
       one CleanInvalid before its B, the L1 is Invalid and reloads the written bytes; the
       coherence checker silent
     - premise: the error injector takes only a valid clean way (every way of the line's set
       offered, exactly one takes it); the memory model's image, the reference model
     - passes in both
   * - ``top_refetch_held_shared``
     - ``dv/tests/mk/dvtop_refetch.mk``. L1 0 holds a line SharedClean; an uncorrectable word
       injected into the cache's clean copy; a DMA read (ReadOnce, no snoop needed) answered
       within 2,000 cycles, OKAY, with the memory data, the line fetched again, logged; a DMA
       write of 8 bytes: by its B L1 0 is Invalid after exactly one CleanInvalid (before the
       refetch or before the write) and no ReadClean; L1 0 and a DMA read then return the
       written bytes; the coherence checker (inclusion every cycle) silent. ``SNP_BACKINV``
       printed, not checked
     - premise: as above
     - passes in both
   * - ``top_refetch_held_two``
     - ``dv/tests/mk/dvtop_refetch.mk``, main configuration (three coherent ports). L1 0 and
       L1 1 hold a line SharedClean, an uncorrectable word injected; the refetch caused by a
       DMA ReadOnce, by a ReadShared of L1 2, or by a ReadShared of L1 1 after it dropped its
       copy silently (its holder bit kept); each read answered within 2,000 cycles, OKAY,
       with the memory data; a DMA write of 8 bytes: by its B every L1 that held or read the
       line is Invalid, each holder got exactly one CleanInvalid and the reader one after its
       answer; every L1 then reloads the written bytes
     - premise: as above
     - passes
   * - ``top_refetch_held_unique``
     - ``dv/tests/mk/dvtop_refetch.mk``. L1 0 holds a line UniqueDirty after an 8-byte store,
       the cache's copy clean with an uncorrectable word: a DMA read snoops first (one
       ReadClean) and returns the stored bytes over the memory data. Main configuration also:
       a ReadNoSnoop of L1 1 (``COH_NONE``, no snoop) of another word meets the uncorrectable
       word, answered within 2,000 cycles, OKAY, the memory bytes, logged; later a DMA read,
       L1 1's ReadShared and L1 0's load return the stored bytes, and after the flush and a
       whole-cache clean memory holds them. The smallest configuration has no request that
       reaches such a line without snooping its holder, so it runs the first case alone
     - premise: as above
     - passes in both
   * - ``top_refetch_partial_wb``
     - ``dv/tests/mk/dvtop_refetch.mk``. Port 0, driven by the test's ACE requester, reads a
       line with ReadUnique (answered under a grant, RACK sent) and is its unique holder; an
       uncorrectable word injected into the cache's clean copy (word 2); port 0 sends a
       WriteBack of the whole line with 8 strobed bytes (word 0), a read-modify-write that
       meets the word: BRESP OKAY within 2,000 cycles; a DMA read then returns the written
       bytes over memory's (the unique holder's WriteBack is performed as a write, the clean
       line refetched transparently), every word OKAY, logged, no snoop to port 0; after a
       whole-cache clean memory holds the same line
     - premise: the requester's W strobes; the error injector as above; the memory model's
       image (the line kept away from the reference model)
     - fails in both (known failing): BRESP OKAY, but the DMA read and memory after the
       clean hold memory's bytes at bytes [0, 8), not the WriteBack's (the refetch found no
       unique holder and wrote nothing); the rest of the line, the log and the snoops as
       expected
   * - ``top_refetch_fixed_ue``
     - ``dv/tests/mk/dvtop_refetch.mk``. A clean line (read whole by the DMA port) gets a
       two-bit error in word 2; then FIXED reads (``ARSIZE`` 3, offset 18) of 2, 4 and 8
       beats, each on its own line alone in its set, and eight back-to-back single-beat
       reads of one line from the ports in turn (each its own ID): every read answered
       within 20,000 cycles, every beat OKAY with memory's bytes (errors chapter: a clean
       line's uncorrectable word is served from a fresh copy), one memory read of the line,
       the uncorrectable log with its bank, way, word and line
     - premise: the error injector hits exactly one way
     - passes in both (on the tree before the refetch-lock wait the FIXED read of 8 beats,
       and in the main configuration the eight single-beat reads, were never answered)
   * - ``top_refetch_poison_ue``
     - ``dv/tests/mk/dvtop_refetch.mk``. Each case after a reset, ``SNP_CTRL`` = 1: L1 0
       stores into word 2 of a line (ReadUnique, UniqueDirty); a DMA ReadOnce of word 6 snoops
       it (one ReadClean), the L1 passes its line with ``CDPOISON`` on word 2 and keeps no
       copy; a clean by address range of the line alone answers ``DONE``, ``ERROR`` and
       ``WROTE``, writes it back once with ``WUSER`` poison on word 2 only and logs the
       victim uncorrectable word; the memory model's poison flag is then cleared, its data
       kept (errors chapter, Poison encoding: the line stays valid and clean with its poisoned
       word). Then FIXED reads (``ARSIZE`` 3, byte 16) of 8, 2 and 4 beats of that line from
       the DMA port, or (a second line, bank 0) eight single-beat reads of word 2 from the
       ports in turn, presented in one cycle: every read answered within 5,000 cycles, every
       beat OKAY with memory's bytes, one memory read of the line after its clean, the
       uncorrectable log with its bank, word 2, syndrome 0x03 and line; at the end the flush,
       a whole-cache clean and memory against the golden image
     - premise: the L1 model's ``CDPOISON`` injection; the memory model keeps ``WUSER``
       poison per word and answers SLVERR on it (its flag cleared by the test)
     - passes in both (on the tree before the refetch-lock wait the FIXED read of 8 beats
       and the eight single-beat reads were never answered, with no memory read)
   * - ``top_refetch_race``
     - ``dv/tests/mk/dvtop_refetch.mk``. Requests racing the refetch of a clean line with a
       two-bit error in word 2 (read whole by the DMA port first), each case on its own
       lines, bank and set checked against the bank hash: two such lines of one set and bank
       read at once (single-beat reads of each from every port in turn, distinct IDs, and a
       FIXED read of 8 beats over each from the DMA port); the line read 8 times while every
       MSHR of its bank is held by misses to other sets (memory latency 300); a clean by
       address range of the line started while 8 reads of it wait for the refetch (latency
       300); an 8-byte write and two line reads from each other port at once. Every request
       answered within 4,000 cycles of its issue, every beat OKAY with memory's bytes (errors
       chapter: served from a fresh copy), one memory read of each uncorrectable line, the
       uncorrectable log and count; the clean DONE with ERROR and WROTE 0 and no memory
       write; each read of the write case the line old or written, the write read back and,
       after a clean (WROTE 1), in memory. A case that leaves requests unanswered fails and
       the cache is reset before the next
     - premise: the error injector hits exactly one way (the second line of a set: every way
       but the first line's offered); the misses reach memory and the reads are accepted
       before the first fill can arrive; no read answered when the clean starts
     - passes in both. On the tree before the refetch-lock wait every failure was a case
       never answered with no memory read of its line: main configuration (seed 1) the two
       lines, the MSHR case and the clean (BUSY after 4,000 cycles; also after 100,000 with
       ``+case_limit``); smallest (seed 2) the MSHR case
   * - ``top_refetch_probe``
     - ``dv/tests/mk/dvtop_refetch.mk``. Two refetches of one set close together, one of
       them of a line L1 0 holds (an uncorrectable word injected into the cache's clean
       copy): a FIXED read of 2 beats of the held line from the DMA port, two single-beat
       reads of it, and reads of the held line and of a second uncorrectable line of its
       set; every read answered within 20,000 cycles with every beat OKAY and memory's bytes
     - premise: the error injector hits exactly one way per line (the second line's way
       skipped for the first)
     - passes in both (before the ordering between refetches of a set, the FIXED read and,
       in the main configuration, the two-line case were never answered: a stale refetch
       and one keeping the held way turned each other away at every pass)
   * - ``top_refetch_probe2``
     - ``dv/tests/mk/dvtop_refetch.mk``. Three refetches of one set queued together behind
       a burst of reads, two of lines L1 0 holds, with misses to other lines in the
       background; twelve timing offsets per configuration, each after a reset: every read
       answered within the bound with memory's bytes
     - premise: the error injector hits one way per line (three ways of the set)
     - passes in both (a probe of waiting refetches waking each other; the case was not
       reached on the tree before the wake-up rule either)
   * - ``top_refetch_excl_armed``
     - ``dv/tests/mk/dvtop_refetch.mk``, main configuration (a port without an L1 is not
       coherent in the smallest, so its exclusives snoop). L1 1 holds a line UniqueDirty
       after an 8-byte store; port 0 (its AXI agent: ReadNoSnoop and WriteNoSnoop with
       AxLOCK, ``COH_NONE``) reads 8 bytes exclusively (EXOKAY, memory's bytes, no snoop); an
       uncorrectable word injected into the cache's clean copy; port 0's exclusive write of
       the same 8 bytes is refetched, its back-invalidation brings L1 1's dirty data into the
       line (one CleanInvalid, L1 1 Invalid), which disarms the line's monitor entries: the
       write fails, BRESP OKAY, and a DMA read and memory after the flush and clean hold L1
       1's bytes over memory's without the exclusive's bytes; logged
     - premise: as above; the Disarm rule of the atomics chapter (the bank chapter's "an
       exclusive write that comes back as a refetch counts as armed" assumes that nothing
       wrote the line since its first pass)
     - fails (known failing): the refetched exclusive write answers EXOKAY, and the DMA read
       and memory hold its bytes over L1 1's data (L1 1's bytes arrived: one CleanInvalid,
       no memory read); every other check passes
   * - ``top_snoop_qch_inflight``
     - ``dv/tests/mk/dvtop_snqch.mk``. QREQn falls while an entry is in use, one fresh line
       per case: L1 0's held CleanInvalid answer to a DMA partial write (its line
       UniqueDirty); the held ReadClean answer of a DMA read answered SLVERR at
       ``SNP_TIMEOUT`` = 200 (the snoop entry alone); a grant whose RACK L1 0 withholds; the
       error read entry of a ReadShared whose fill memory answered SLVERR, RACK withheld. For
       300 cycles QACCEPTn high, QDENY low, QACTIVE high, ``PWR_STATUS`` Q_REQUEST with the
       bank not idle; then QACCEPTn falls after the CR (the RACK) and the write's B, within 64
       cycles of the later; Q_STOPPED (every bank idle, retained, no clock edge); after the
       exit L1 0 Invalid (one CleanInvalid) and the DMA's bytes over the L1's, or SharedClean
       and the L1's dirty bytes, or one CleanInvalid for a later DMA write (none after the
       error read). ``DENY_PENDING``:
       no QDENY while nothing waits, QDENY once a DMA read waits, served in Q_DENIED while the
       answer is still held, then Q_RUN and a second request accepted. ``CLEAN_FIRST`` with
       another line dirty: the quiesce clean back-invalidates the held line (answer held, no
       accept), then Q_STOPPED clean with the L1's bytes in memory; ``SNP_BACKINV`` one.
       ``SNP_SENT`` and ``SNP_DIRTY`` per case
     - premise: the L1 model's held answer and withheld RACK; the chapter's timeout answer
     - passes in both
   * - ``top_snoop_cg_inflight``
     - ``dv/tests/mk/dvtop_snqch.mk``. ``CG_IDLE_CYCLES`` = 4: a grant whose RACK L1 0
       withholds, a snoop entry alone after its trigger's timeout (held ReadClean answer), a
       held CleanInvalid answer with its DMA write waiting, an error read entry (fill
       answered SLVERR, RACK withheld): for 300 cycles the bank's clock
       (probe of its own clock input) has an edge in every cycle while every other bank is
       gated; after the RACK or the CR the bank is gated 5 cycles after its last activity
       (lim + 1), busy until at least that event and gated within 69 cycles of it; data, L1
       states and snoop counts as in ``top_snoop_qch_inflight``
     - premise: the gate checker (``gib_pwr_gate_chk``) and ``gib_tb_pwr_probe``
     - passes in both
   * - ``top_snoop_en_change``
     - ``dv/tests/mk/dvtop_snqch.mk``. Port 0 driven by the test's ACE requester. EN set:
       ReadShared answers IsShared; a DMA write of the line sends port 0 one CleanInvalid; a
       whole-cache clean-invalidate back-invalidates its other line (one CleanInvalid,
       ``SNP_BACKINV`` one). EN of port 0 cleared: ReadShared answers RRESP[3:2] 0 with the
       line's bytes; with its RACK withheld a DMA write completes and port 0 gets no snoop;
       (main) a ReadShared of a line L1 1 holds UniqueDirty sends it no snoop and returns the
       cache's bytes; ``SNP_SENT`` unchanged, ``SNP_FILTERED`` moved only by the DMA write and
       read and L1 1's ReadUnique (main; nothing in the smallest: no port enabled). EN set again:
       IsShared, a DMA write waits for the withheld RACK (300 cycles, no snoop, no B), then one
       CleanInvalid after the RACK and the B after it; a line read while EN was clear is
       tracked again
     - premise: the register's rule (no line held, no RACK waiting when EN changes)
     - passes in both
   * - ``top_track_rack_err``
     - ``dv/tests/mk/dvtop_parity.mk``. Port 0 driven by the test's ACE requester
       (``gib_test_parity_ace``), ``SNP_CTRL.EN`` for port 0: ReadShared A of a fresh line,
       its fill answered SLVERR (first memory read only): SLVERR on every beat, data zero;
       A's RACK withheld, ReadShared B (another ID) misses, OKAY with IsShared, memory's
       bytes; A's RACK pulsed, then a DMA write of 8 bytes of the line while B's RACK is
       withheld 600 cycles: no snoop reaches port 0 and the write has no B; after B's RACK
       exactly one CleanInvalid of the line, then B OKAY; the read-back holds the write
     - premise: memory error range removed after its one read; the grant of the chapter
       (Snoop and grant entries, RACK)
     - passes in both
   * - ``top_excl_tag_parity``
     - ``dv/tests/mk/dvtop_parity.mk``. Four rounds: an exclusive read of 8 bytes of line L
       (clean, or dirty by a plain write of another ID first) and a second reservation of
       another ID on a line of L's set or of another set of the bank; one tag bit of L's way
       flipped (backdoor; premise: L in way 0, valid, dirty as made); a read of another line
       of the set finds it (tag parity log: bank, way 0, the lookup's line; count 1); the
       exclusive writes: L and the same-set line OKAY, nothing written, the other set's
       EXOKAY; read-backs against the image (a dirty L back to memory's bytes)
     - exclusive monitor model with the set disarm (``gib_ref_excl_cache::tag_parity``), the
       test's line images
     - passes in both
   * - ``top_snoop_tag_parity_held``
     - ``dv/tests/mk/dvtop_parity.mk``. L1 0 holds a line SharedClean; one tag bit of its way
       flipped; a DMA read of another line of the set finds it: ``ERR_INFO(3)`` VALID, bank,
       way 0, word and syndrome 0; ``ERR_ADDR(3)`` the lookup's line (the set of the L1's
       line); ``ERR_COUNT(3)`` 1; ``IRQ_RAW`` bit 3, ``IRQ_STATUS``, the pin with the reset
       enable, W1C. The directory probe is off from the injection until the L1 evicts the
       line (the lost inclusion is a known limitation, not checked here)
     - premise: the line in way 0 (lowest invalid way), the backdoor's entry observation
     - passes in both
   * - ``top_snoop_dir_parity``
     - ``dv/tests/mk/dvtop_snperr.mk``. ``SNP_CTRL.EN`` for every coherent port but the last
       (main 0 to 2; smallest 0); one bit of a way's directory entry flipped by the directory
       parity backdoor (RAM and the directory checker's shadow). L1 0 holds X SharedClean, the
       unique bit flipped: two DMA reads send no snoop (not unique) and are each reported
       (``SNP_ERR_LOG`` KIND 3 with X's line, ``SNP_ERR_COUNT`` + 1, ``IRQ_RAW`` bit 10, W1C),
       a grant in another way of the set between them reports nothing (the entry keeps its bad
       parity); a DMA write of 8 bytes sends exactly one CleanInvalid to every enabled port and
       none to a disabled one, and is reported once; the read-back holds the write, no snoop,
       no report. A resident line without holder, the unique bit flipped: a ReadUnique of L1 1
       (smallest: L1 0) snoops every other enabled port (CleanInvalid), not the requester, is
       reported; the grant's entry then makes a DMA read send the L1 one ReadClean. Each step's
       count checked on its own
     - premise: the way holds the line with the entry of the chapter's writes (backdoor's
       observation); the probe off while L1 0 holds X with the bad entry
     - passes in both
   * - ``top_snoop_backinv_timeout``
     - ``dv/tests/mk/dvtop_snperr.mk``. ``SNP_TIMEOUT`` = 200; every way of a set of bank 0
       held UniqueDirty by L1 stores, every L1 holding its next snoop answer; a DMA line read,
       then (another set) a DMA write of 8 bytes, of one more line: exactly one CleanInvalid,
       to the PLRU victim's holder (``SNP_BACKINV``, ``SNP_SENT`` + 1); the trigger answered no
       sooner than 200 cycles after its issue, SLVERR on every beat with data zero (read) or on
       B with nothing written and no fetch (write); ``SNP_ERR_LOG`` KIND 1, the holder's port,
       the victim's line; count; ``IRQ_RAW`` bit 10. A DMA read of the victim waits while the
       answer is held (600 cycles); after the late answer it returns the L1's bytes
       (``SNP_DIRTY`` + 1), the L1 Invalid, no further error; the trigger again goes ahead
       without a back-invalidation or snoop, the victim written to memory once; read-backs
     - premise: the L1s' lines fill the set (at most two per L1 set of the model)
     - passes in both
   * - ``top_snoop_maint_timeout``
     - ``dv/tests/mk/dvtop_snperr.mk``. ``SNP_TIMEOUT`` = 200; L1 0 holds X UniqueDirty and
       holds its next snoop answer; a clean-invalidate by range of X: for four times the
       timeout ``MAINT_STATUS`` BUSY without DONE, one CleanInvalid, ``SNP_BACKINV`` and
       ``SNP_SENT`` + 1, no memory write of X, a DMA read of another line of the bank answered;
       the timeout logged once (KIND 1, PORT 0, X; count; ``IRQ_RAW`` bit 10); after the late
       answer DONE and WROTE without ERROR, ``SNP_DIRTY`` + 1, no second back-invalidation,
       snoop or error; L1 0 Invalid; one memory write, memory holding the L1's bytes; the
       read-back reads memory (X gone from the cache) and returns them with no snoop
     - the chapter's rule: a maintenance pass has no trigger and keeps retrying
     - passes in both
   * - ``top_snoop_err_sat``
     - ``dv/tests/mk/dvtop_snperr.mk``. ``SNP_ERR_COUNT`` set to 0xFFFFFFFD through the
       testbench's snoop error counter backdoor (read-only, no preset) and read back; then
       real events (L1 0 answers the CleanInvalid of a DMA write to its SharedClean line with
       ``CRRESP.Error``: B OKAY, the write performed, the port removed): two reach 0xFFFFFFFF,
       three more leave it there (no wrap), the W1C of ``SNP_ERR_LOG`` leaves it, a deposit at
       the maximum and one event keep it; the log holds the first event after each clear
       (KIND 0, PORT 0, its line), ``IRQ_RAW`` bit 10
     - premise: the backdoor deposit (as ``top_err_sat``); the expected count from the events
       the L1 model answered with the error
     - passes in both

Cover points (``gib_tb_snoop_cov`` bound to ``gib_l2c_top``, from the top-level ACE ports
alone; ``gib_tb_snoop_bank_cov`` bound to every ``gib_bank``, from its snoop event port;
checked by ``make coverage`` from ``dv/coverage/cover_points.txt``): ``snoop_wb_cross`` (a
snoop reaching a port while its WriteBack of the line is outstanding: the snoop was serialised
first, the WriteBack is dropped), ``snoop_evict_cross`` (the same for an Evict),
``snoop_dirty_data`` (a CR with PassDirty and DataTransfer), ``snoop_grant_wait`` (a request to
a line taken while a tracking read of it is between its AR and its RACK, answered after that
RACK, the RACK at least 12 cycles after the request), ``snoop_backinv``, ``snoop_timeout``, and
the CR error and poison events.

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
     - passes: ``top_perf_hit_latency_gated`` (10 cycles; the bank's closed gate before
       each AR checked by the probe ``gib_tb_pwr_probe``), ``top_perf_hit_latency``
   * - Read-hit latency, every burst shape
     - Gating at its reset settings, prefetch off, cache idle; per port and bank one resident
       line read as a whole-line WRAP (``ARLEN`` beats a line - 1) from every beat, and INCR
       from every beat to the line end; data against the model, no memory read
       (``top_wbpwr_hit_wrap``, both configurations)
     - at most 10 cycles
     - passes in both configurations: 10 cycles for every shape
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
     - (a) Cycles from a unit's last activity (last cycle with its registered ``idle`` low)
       to the first cycle without an edge of its gated clock, seen by the probe
       ``gib_tb_pwr_probe`` on the unit's clock input, default settings, every bank and the
       prefetcher; (b) clean idle cache: cycles of ``clk`` from the first cycle with
       ``qreqn`` low to the first with ``qacceptn`` low, both ``q_clean_first`` values
     - (a) at most 16; (b) at most 64
     - passes: ``top_perf_clock_gate`` (a: 9 cycles), ``top_perf_qaccept`` (b: 8 cycles)
   * - Prefetch benefit
     - The project's kernel: four cores (ports 0 to 3) stride with different PC-local
       deltas over shared 4 KiB pages; run with ``pf_enable`` 0 and 1, same seed; demand
       misses from the miss counters; accuracy = useful / (useful + useless)
     - misses at least 40 % fewer, accuracy at least 70 %
     - planned
   * - Write-back batching
     - The project's bursty workload (``dv/tests/cases/gib_wbatch_bursty.svh``) against the
       memory model's self-refresh (idle time 200, exit latency 150 cycles), run with
       ``WB_CTRL`` = ``SR_EN`` and with ``SR_EN`` and ``BATCH_EN``, same stimulus; exits and
       cycles with ``mem_sr_active`` high counted by the model (:doc:`wbatch`, Figures)
     - exits with batching on at most half; residency higher; no fill waiting on the victim
       buffer; memory image equal to the model's
     - exits and residency met: ``top_perf_wbatch`` (exits 41 to 6, residency
       97,314 to 105,543 cycles); fails (known failing) on misses waiting for victim
       buffer room during a wake (see Write-back batching and DRAM self-refresh)
   * - Cross-page prefetch
     - The cross-page kernel of :doc:`vahint` (Verification): PC-local strides over
       consecutive virtual pages on scattered physical pages, translations inserted before
       each page is entered; run with ``VAH_CTRL.ENABLE`` 0 (page-limited prefetcher) and
       1, same addresses; demand misses and accuracy as above
     - misses at least 25 % fewer than with ENABLE 0, accuracy at least 70 %
     - fails (known failing): ``top_perf_vahint`` 9.0 % fewer at 100 % accuracy,
       ``top_perf_vahint_wide`` 23.5 % (see Virtual-address hint tests)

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
       ``q_clean_first`` values, no lost line after exit (read back). Done so far: three
       points of the window per policy (0, 125 and 250 cycles into a 500-cycle hold), not
       every cycle; ``top_qch_race_sweep*`` sweeps QREQn over every cycle of the window
       (memory latency 48, offsets 0, 1, 2, ... until the round whose window closed before
       QREQn, both policies). Cover point ``race_hits`` of ``gib_tb_pwr_cov`` (a falling edge of
       ``qreqn`` while a memory read and a memory write of two lines of one bank and set are
       outstanding), required non-zero by the test
     - reached: ``top_qch_race``, ``top_qch_race_client``, ``top_qch_race_sweep*``
   * - Range clean-invalidate against a write merging into a pending MSHR in the range
     - A read miss to line X with long memory latency; a write to X merges into its
       MSHR; the clean-invalidate of a range holding X is started over APB before and
       after the merge, at each cycle of the window. Checks: after done, X is not in the
       cache (a later read misses) and memory holds the write. Done: twelve write offsets,
       30 cycles apart, across a 500-cycle fill; the bank probe ``gib_tb_maint_cov`` counts
       a line step meeting an MSHR that holds a merged write and a write merging into the
       MSHR a line step waits for, each required non-zero
     - reached: ``top_maint_race_merge``, ``top_maint_race_merge_client``
   * - AtomicCompare to a line whose victim is still in the buffer
     - Make X dirty, evict it by misses to its set, delay its writeback B; send an
       AtomicCompare (match and mismatch, both halves) to X while the entry waits.
       Checks: the atomic waits for the B, then fetches X; returned old value and final
       value
     - reached: ``top_atomic_miss*`` (cover point checked; one matching compare, lower
       half)
   * - A prefetch fill landing in a way being shut down
     - Restrict a partition to way W; train a stride so the prefetcher issues into a set
       of that partition; with long memory latency start the shutdown of W while the
       prefetch MSHR holds W. Checks: the shutdown waits for the fill, then invalidates
       the line, the way powers down, no later hit in W. The Maintenance engine chapter
       sends no prefetch event for a line invalidated by maintenance, so no useless event
       is checked. Done: the shutdown started during the stream or after it at swept
       points; ``gib_tb_maint_cov`` counts prefetch fills installed in W between a bank
       taking the shutdown and its done (required non-zero), and checks no allocation into
       W after the shutdown is taken and no install after its done
     - reached: ``top_maint_race_pfway``, ``top_maint_race_pfway_client``
   * - The history ring overwriting an entry the trainer walks
     - Smallest configuration (32 entries): one PC with a long chain, then a burst of
       events from other contexts faster than the trainer, so the ring wraps onto the
       chain during the walk. Checks: the walk ends at the overwritten link, the trained
       deltas equal the reference model's
     - reached: ``pf_overwrite*`` (unit, cover points checked), ``top_pf_race*`` (top,
       cover point checked)
   * - An uncorrectable error on a dirty victim
     - Write X (dirty); flip two bits of one word of X in the data RAM through the RAM
       model's test backdoor; evict X. Checks: the writeback has ``WUSER`` poison on
       that word only, ``ERR_ECC_UNCORR_VICT`` logged with word and syndrome, ``irq``
       high, the other words intact in memory, a later read of X gets SLVERR on that
       word's beats from the memory model
     - planned

Formal proofs
-------------

``make formal`` (``dv/formal/formal.mk``) runs SymbiYosys on a harness per block
(``dv/formal/gib_fv_*.sv`` with its ``.sby``): the real RTL of the block, free inputs
constrained by assumptions to what the surrounding units may do, and properties written as
clocked assertions of one expression (the form Yosys reads). Each proof is by k-induction
(engine smtbmc with yices), strengthened where needed by invariants that are themselves
proved (shadow state equal to the block's own counters, queue contents). A proof passes
only with ``DONE (PASS)`` for every task; a failed or undecided proof, a missing tool or a
time-out fails the target. The same harnesses, with the same assertions and assumptions as
concurrent SVA, run in Verilator under random stimulus that keeps the assumptions, together
with the bound checkers of the cells inside (tests ``fv_sim``, ``fv_sim_s2``, testbench
``dv/formal/tb_gib_fv.sv``); the run fails if a harness never reaches its interesting
states (credits exhausted, Q-channel stop, deny and exit, a full MSHR file, merges and
releases, buffer overwrite, drop and release, every arbiter input requesting, a marked FIFO
word leaving, a full FIFO, a fall-through bypass).

.. list-table::
   :header-rows: 1
   :widths: 22 62 16

   * - Block (harness)
     - Properties proved
     - Status
   * - MSHR allocator (``gib_fv_mshr_alloc``: ``gib_mshr_file``, smallest configuration)
     - allocation takes a free entry; free count plus valid entries equals
       ``mshrs_per_bank``; no two valid entries hold one line; a miss request names an
       allocated entry not yet issued, with its line (each entry issues once); the fill
       queue never overflows and offers only filled entries; a released entry is free in
       the next cycle; at most 1 + ``mshr_secondaries`` targets. The demand reserve and
       "released only after its fill" are assumptions of the harness (the tag pipeline's
       rules), asserted at run time by ``gib_mshr_file_chk``
     - proved
   * - Bank credits (``gib_fv_bank_credit``: crossbar ``gib_credit_counter`` and the bank's
       ``gib_bank_in``, both configurations' depths)
     - credits plus flits queued plus credit in return equal ``bank_queue_depth`` at every
       cycle; neither queue holds more than its depth (no flit meets a full queue); a queue
       offers a flit exactly when it holds or receives one; one credit per flit taken
     - proved
   * - Prefetch buffer (``gib_fv_pf_buf``: ``gib_pf_emit``)
     - each candidate past the recent-line filter goes to exactly one of queue, buffer,
       overwrite, drop; occupancy at most 16; when full only an MRU candidate enters and
       the oldest is lost; a move only with the release flag; first-in first-out order (a
       watched entry leaves only as the oldest, with its value); candidates stay in the
       trigger's page
     - proved
   * - Q-channel state machine (``gib_fv_qch``: ``gib_pwr_qch``)
     - the device rules of the AMBA Low Power Interface Specification, chapter
       "Q-Channel interface" (QACCEPTn and QDENY change only as the handshake rules allow,
       never together, never QACCEPTn low with QDENY high, both low out of reset), given
       the controller's QREQn rules; ``q_state`` agrees with the outputs. That QACCEPTn
       falls only with the ports and banks drained is the sequencer's, checked at run time
       by ``gib_pwr_ctrl_chk``, not proved
     - proved
   * - Crossbar arbiter (``gib_fv_wrr``: ``gib_wrr_arbiter``, 2 and 6 inputs)
     - grant one-hot, only to a requester, valid exactly with a request; no starvation: a
       waiting input sees at most (N - 1) x 15 grants to others
     - proved
   * - Common FIFO (``gib_fv_fifo``: ``gib_fifo``, depths 2, 3, 4 and 16, with and
       without fall-through)
     - data order: any one pushed word, chosen by the solver, leaves unchanged after every
       word ahead of it and before every word behind it; a fall-through bypass passes the
       input word; occupancy equals pushes minus pops (a shadow count); ``in_ready``,
       ``out_valid``, ``full`` and ``empty`` as the cell's header specifies; invariants:
       pointers in range, write pointer = read pointer + occupancy, the marked word's slot
       holds its data. Also run in Verilator (``fv_sim``: depth 3, and depth 4 with
       fall-through)
     - proved
   * - Round-robin arbiter (``gib_fv_rr``: ``gib_rr_arbiter``, 2, 3, 4, 6 and 16 inputs)
     - the grant equals the harness's own choice (first requester at or after a pointer
       kept by the specification's rule, circularly), so it is one-hot or zero and only to
       a requester; valid exactly with a request; ``grant_idx`` names it; the arbiter's
       pointer equals the specification's; no starvation: a requester that keeps its
       request sees at most N - 1 grants with advance to others (invariant: grants seen
       plus the circular distance from the pointer stay below N). Also run in Verilator
       (``fv_sim``: 3 and 6 inputs)
     - proved

Coverage
--------

``make coverage`` (``dv/coverage/coverage.mk``) builds every model of ``make test`` once
more with Verilator's ``--coverage-line --coverage-user`` (in ``COV_OUT``, default
``build/coverage``), runs every registered test in it (``COV_TESTS``, default all) under
the verdict rules of ``make test``, each test writing its own coverage data, and merges the
data of the tests that pass with ``verilator_coverage``. The data of a failing test is not
merged. The target fails when total line or branch coverage is below 90 %, when a checked
cover point is not hit, when an exclusion has no reason or no longer matches its line, when
a model does not build, when a test outside ``dv/tests/known_failing.txt`` fails, when a
source file changed while the models were built (two models read different versions of it,
which Verilator records per model), or when a tool is missing. ``make coverage-report``
repeats the merge and the report on the data of the last run.

What it measures, on the files under ``rtl/`` only, both shipped configurations, every
instance and every test merged:

- Lines: the source lines of the statements of Verilator's line and branch points (always
  and initial blocks, functions, case items, the arms of ``if`` and ``?:``). A line is hit
  when a test executed it in some instance. A continuous assignment without ``?:`` has no
  point, so it is not counted. Code that no shipped configuration elaborates (generate
  branches, parameter checks with ``$error``) has no point either. Package functions count
  whoever calls them, the testbench included.
- Branches: both arms of every ``if`` (an ``if`` without ``else`` has an empty else arm),
  every ``else if`` arm, both arms of every ``?:`` and every ``case`` item, each hit when
  taken once. Verilator records if and ``?:`` arms as branch points apart from the line
  points and case items as line points; the lcov file that ``verilator_coverage
  --write-info`` writes lists as BRDA records every point of a source line that has more
  than one (block and covergroup points included) and its BRH count is not the number of
  arms hit, so the branch figure is counted from the coverage database.
- Exclusions: ``dv/coverage/exclusions.txt``, one line range or one branch arm each, with
  the text of its first line and the reason: constant functions that only the elaborator
  evaluates, branch arms fixed by a parameter in both shipped configurations, and a case
  default that no value of its selector reaches. Excluded lines and arms are counted apart
  and printed with their reasons.
- Functional coverage: every covergroup bin (ignore bins left out) and cover property, with
  those never hit listed. The test-plan cover points that have a collector in the database
  are checked from ``dv/coverage/cover_points.txt`` (a name and a regular expression over
  the bins each): hit when every matching bin is hit. Cover points kept as counters that
  their own tests require non-zero (the race counters of ``gib_tb_maint_cov``, the probes,
  the formal harnesses in Verilator) and rows without a collector are not checked here.
- Toggle coverage is not measured.

Reading the report (``COV_OUT/summary.txt``, also printed): the table of lines and branches
hit against total per unit folder of ``rtl/`` and in total, with the excluded lines and
branches; the exclusions and their reasons; the ten largest uncovered areas (runs of
uncovered lines with no covered line between them); each covergroup with its bins hit and
those never hit; each checked test-plan cover point as HIT, NOT HIT (with the bins never
hit) or MISSING (no bin matches); and a last line with the verdict. ``uncovered.txt`` lists
every uncovered line area and branch arm (file, line, column, arm) and the figures per file;
``annotate/`` holds the sources annotated by ``verilator_coverage`` (a line starting with
``%`` was never executed, one starting with ``~`` has a point never hit); ``coverage.info``
is the merged data for lcov viewers.

Mutation testing
----------------

Thirty one-line RTL faults, drawn once with ``shuf`` across the units (half in control
logic), are kept in one table (old text, new text, the test that catches it). Each is
applied to a copy and run against its test in the smallest configuration that has the
line. A surviving mutant gets a new test or is proved equivalent with eqy or mcy; at most
two are waived, each with a reason.

- ``dv/mutants/rtl.tsv`` holds the thirty RTL mutants (``rcN`` control logic, ``rdN``
  datapath; columns id, file, line, old text, new text, test), ``dv/mutants/cells.tsv``
  those of the common cells. The RTL lines are drawn from the logic lines that
  ``dv/mutants/lines.sh`` lists (assignments, conditions, case items; no comment,
  declaration, port list or generate-if), with the ``shuf`` command and seed, the files
  left out and the rule that spreads the draw across the units in the table's header.
- ``make mutants`` runs ``dv/mutants/run.sh`` on both tables: each mutant in its own copy
  of the repository under ``MUTANTS_OUT`` (default ``build/mutants/<id>/``), with its own
  build, ``MUTANTS_JOBS`` at a time (each then compiles with one job); ``MUTANT_TABLES``
  and ``MUTANTS_IDS`` select tables and ids. A mutant is killed when its test fails in
  simulation; a failed build, a missing line or a time-out is no kill.
- A mutant whose fault cannot reach the unit's outputs has the test ``eqv:<miter>``:
  ``dv/mutants/equiv.sh`` builds the mutated module and proves, with SymbiYosys
  (k-induction), that the miter's two copies give the same outputs, and covers a
  non-trivial output. The proof is sequential: the one such mutant (``rc12``, an extra
  read of the history ring whose data is never used) loads the RAM's read register in
  more cycles, which the combinational partitions of eqy cannot match.
- Status: RTL table 29 killed, 1 proved equivalent, none waived. Three mutants first
  survived and gained a directed check or a corrected test: ``rc5`` (the bank sweep's
  last set; ``bank_maint`` now writes a dirty line in the first and the last set),
  ``rd11`` (a partial write into a poisoned word; ``bank_ecc`` now checks that the stored
  codeword is unchanged) and ``rc9`` (the Q-channel stopped state, reached by
  ``pwr_q_accept``). ``cc17`` of the common cells survives as documented in its table.

Prefetcher unit tests
---------------------

``tb_gib_prefetch`` (``dv/unit/prefetch/``) runs the prefetcher ``gib_prefetch`` alone,
in both shipped configurations, against the transaction-level reference model
``gib_ref_prefetch`` (``dv/model/gib_ref_prefetch.sv`` and its parts
``gib_ref_pf_hist``, ``gib_ref_pf_itab``, ``gib_ref_pf_dt``, ``gib_ref_pf_throttle``,
``gib_ref_pf_qbuf``), written from the prefetcher's microarchitecture chapter
(:doc:`prefetch`) and the paper "Hyperion: A Highly Effective Page and PC Based Delta
Prefetcher" (sections 2.2 and 4.1 to 4.5), never from the RTL.

Environment:

- An event driver per bank presents ``pf_event_t`` events (valid only, at most one per
  bank per cycle, optionally held back to a given cycle); a request monitor drives
  ``pf_req_o.ready`` (always, a percentage, or stalled) and checks that a request waiting
  for ready stays unchanged; the events' access times come from the testbench's free-running
  16-bit time base, started near its wrap.
- The scoreboard feeds the model exactly the work events the unit reports taken
  (``trc_ev_taken``), in cycle order and bank order within a cycle, and checks, cycle by
  cycle: the taken events of a cycle are the first work events in bank order, at most
  four, never a non-work event, none while ``pf_enable`` is low; each trigger mark's level
  (``trc_trig_level``) against the model's epoch rule, and the ``throttle_level`` output;
  each candidate (``trc_cand``: line, partition, level after the throttle, in the model's
  order, with the recent-line filter's verdict) and its destination (queue, buffer,
  overwrite of the oldest, dropped) against the queue and buffer occupancy; each buffer
  move (``trc_buf_move``) against the release rule, both when it happens and when it is
  due; ``pf_req_o.valid`` against the queue occupancy and each transfer against the
  queue's oldest request; ``idle`` only after a cycle with no event and nothing
  outstanding; at the end the five cumulative counters.
- The model applies each taken event in full before the next: history ring insert with
  PC and page links, index-table update and stale-head sweep, training walk of both chains with the latest
  timely request time, the depth bound and the live test, delta recording with the touched
  marks and smallest-count replacement, total increment and halving, delta-table
  allocation, then the trigger's items (delivery at a total of 8, confidence levels by
  cross-multiplication, page limit, order, duplicates, eight at most). The throttle level
  of the cycle the unit marks a trigger is applied then, and the recent-line filter after
  it.

.. list-table::
   :header-rows: 1
   :widths: 16 58 18 8

   * - Test (``+test=``)
     - Checks
     - Cover points (checked by the test)
     - Status
   * - ``random`` (seeds 1, 3, 5 main; 2, 4, 6 smallest)
     - requesters with their own strides over a shared pool of pages: misses, fills after
       20 to 300 cycles, first hits of lines the unit prefetched, demand hits to lines not
       prefetched, useful and useless reports by phase; calm traffic and bursts from every
       bank (events dropped); ready always, often, rarely and stalled; ``pf_enable`` low for
       a while; thresholds and a short epoch from the seed
     - at least 50 requests checked, 100 trainings
     - see below
   * - ``halving``
     - 24 trainings of one PC: delivery from a total of 8, halving of the total and every
       local count at 15, twice; the triggers right after each halving
     - halvings 2; triggers after a halving 2; MRU and LRU candidates
     - see below
   * - ``replace``
     - a ninth and later deltas evict the untouched slot with the smallest count; a walk
       with ten distinct deltas keeps eight; more contexts than ways in one delta-table set
       (replacement pointer)
     - slot replacements 4; discards 2; entry replacements 2
     - see below
   * - ``pagelimit``
     - deltas +-6 and +-40 at page offsets 0 to 63; a PC chain across a page boundary; deltas
       of 64 and more never recorded
     - items cut by the page limit 6; deltas out of range 9
     - see below
   * - ``pfbuf``
     - with ready low: queue full, buffer full, MRU candidates over the oldest, LRU
       candidates dropped; release with the queue full, then drain; buffer filled with the
       flag clear stays; a release that finds the buffer empty; moves beside candidates
     - buffer entries 16; overwrites 2; drops 2; moves 16; buffer full
     - see below
   * - ``throttle``
     - 600-cycle epochs with chosen accuracy, a trigger every 7 cycles across every epoch end:
       FULL, STOP, recovery on fewer than 16 events, LRU_ONLY between the thresholds, back to
       FULL, STOP lifted by an accurate epoch; events on the epoch's last cycle and the next
     - triggers at each level 20; changes to STOP 2, to FULL 2; recovery 1
     - see below
   * - ``overwrite``
     - the history ring overwriting an entry the trainer walks: the first hit's own insert
       overwrites the oldest entry, its chain head (walk ends, nothing recorded), against
       the same entry one insert younger (read, delta recorded); a PC head left 2.5 ``H``
       inserts old, which the stale-head sweep must invalidate before it reads as live again
     - walks ended by the event's own overwrite 20; entries read at age ``H`` 20; ways
       swept 2
     - see below
   * - ``nopf``
     - demand hits to lines not prefetched, useful, useless and the unused kinds 6 and 7
       neither train nor trigger; with ``pf_enable`` low no work event is taken or counted
       as dropped and no release; afterwards triggers as the model predicts
     - ignored work events 3 per bank
     - see below
   * - ``evdrop``
     - every bank presenting a work event every cycle while the walks keep the engine busy:
       events dropped at the input, taken ones the first in bank order, ``cnt_dropped``
     - events dropped 20; cycles with a drop 10
     - see below
   * - ``order``, ``dup``
     - equal local counts in slot order; PC and page items merged by cross-multiplied
       confidence, the later of two equal deltas removed
     - duplicates 3
     - see below

The scoreboard also fails ``idle`` low for 256 cycles after the last event with nothing
outstanding (the longest lag seen is about 110 cycles, a full event queue of full-depth
walks).

Status: registered in ``dv/tests/mk/pftb.mk`` as ``pf_<test>`` (main configuration) and
``pf_<test>_client`` (smallest), plus ``pf_random_s3``, ``pf_random_s5``,
``pf_random_s4_client`` and ``pf_random_s6_client``: 26 tests, all pass. Each model rule
was also checked for sensitivity by running the tests with one rule of the model changed
(halving at 14, tie order by higher slot, a 15-entry recent-line filter, liveness up to
age ``H + 1``, the full buffer taking LRU instead of MRU candidates, 15 samples for an
epoch, no stale-head sweep): every change made at least one test fail.

Virtual-address hint tests
--------------------------

Tests of the virtual-address hint channel, the hint table and cross-page prefetch
(:doc:`vahint`), written from that chapter and the prefetcher's (:doc:`prefetch`), never
from the RTL. The reference model ``gib_ref_prefetch`` has the hint table
(``dv/model/gib_ref_pf_vah.sv``: first invalid entry else the round-robin pointer, update in
place, page and port invalidation, flush, reverse lookup by the lowest index, forward
lookups of the neighbouring virtual pages) and applies every table write at the time the
chapter gives it (an operation at the end of the cycle after its transfer, a flush at the
end of its own cycle, an operation before a flush of the same cycle); a work event is
applied at its hint lookup (``trc_hint_look``, H1) with the reverse lookup over the writes
before H1, recorded in its history entry; PC-chain deltas are virtual when both accesses
have a hint of one port; a trigger's forward lookups see the writes before H1 + 2; its items
get their place (in the page, next, previous), the page test (page limit with ENABLE low,
else translation and DRAM window), then order, duplicates, the first eight, throttle and
filter as before; the items dropped for no hint or outside the windows and the cross-page
requests taken are counted as the VAH counters count them.

At the top level the checker ``gib_tb_pf_check`` (``dv/top/``) runs that model in every test
below: two bound probes give it the prefetcher's events, trace and requests (its gated
clock) and the hint channel, flush and table write trace (the ungated clock); a recorded
cycle is applied two cycles later, once every table write its lookups may see is known.
Every hint lookup, table write (``trc_hint_apply``, ``trc_hint_op``, ``trc_hint_flush``),
trigger level, candidate (translated line, partition, level, destination, cross-page bit),
buffer move and request is compared. The window monitor ``gib_tb_vah_win_mon`` checks every
master read burst, line by line, against the enabled windows. The hint channel agent
(``dv/agents/gib_vahint_agent.sv``) offers operations with random valid delays and holds
them until ``hint_ready``.

.. list-table::
   :header-rows: 1
   :widths: 20 56 16 8

   * - Test
     - Checks
     - Cover points (checked by the test)
     - Status
   * - ``pf_vahint`` (unit; seeds 1, 3 main, 2, 4 smallest)
     - the random test's traffic with requesters walking scattered virtual pages: hints of
       the current and next page on entering a page, wrong hints outside the windows, page
       and port invalidations, the reserved operation, ports out of range, flushes, two
       ports mapping the same physical pages, a burst of more inserts than entries, ENABLE
       off and on under traffic, a window hole and a disabled window; every lookup, table
       write trace, candidate with its cross-page bit and request against the model; the
       six hint counter increments and the table occupancy at the end
     - found hints 50, cross-page candidates 20 and requests 10, virtual deltas across a
       page 20, items dropped for no hint 5 and outside the windows 1, replacements 5,
       invalidated entries 5, flushes 1, no-effect operations 1, traced writes 100
     - passes: ``pf_vahint``, ``pf_vahint_s3``, ``pf_vahint_client``,
       ``pf_vahint_s4_client``
   * - ``vahint_timing`` (unit; main and smallest)
     - the sample points: a miss whose two items lie in the next page, with the next page's
       hint inserted, its own page's hint inserted, or the table flushed in each cycle from
       4 before to 10 after the event; an insert and a flush writing the table in one cycle
       (the flush wins) and next to each other; window bounds (a one-page window, windows
       ending just below and starting just above the target page, a disabled window)
     - each mode: cross-page candidates issued and not issued; insert kept and flushed; no
       candidate outside the windows (fails the test)
     - passes: ``pf_vahint_timing``, ``pf_vahint_timing_client``
   * - ``top_vahint_ops``
     - every operation with random valid delays: table filled over two ports, update in
       place, replacements, page invalidation of a present and an absent key, port
       invalidation, reserved operation and ports out of range, back-to-back operations,
       FLUSH alone and among operations, CNT_CLEAR; the six counters and ``VAH_STATUS``
       against the model after each step; then strided traffic through the hints
     - replacements 4, flushes 2, no-effect operations 3, update in place 1
     - passes: ``top_vahint_ops``, ``top_vahint_ops_client``
   * - ``top_vahint_inval``
     - strided streams over scattered virtual pages under invalidation: the next page's
       hint invalidated right after its insert, the current page's in the middle of the
       page, whole ports, remappings to another physical page, two flushes over APB; no
       target may use a translation invalidated before its lookup (model, per lookup cycle);
       counters after each phase
     - cross-page requests, items dropped for no hint, invalidations, 2 flushes
     - passes: ``top_vahint_inval``, ``top_vahint_inval_client``
   * - ``top_vahint_window``
     - correct hints, then next-page hints to pages outside every enabled window (covered
       by a disabled window, next to an enabled one), then a window disabled while its
       pages are read: every master read inside an enabled window, no memory read of and
       no prefetch request to the pages outside, ``VAH_CNT_WINDOW`` and ``VAH_CNT_NOHINT``
       against the model
     - cross-page requests with correct hints, items dropped outside the windows
     - passes: ``top_vahint_window``, ``top_vahint_window_client``
   * - ``top_vahint_latency``
     - memory latency 600 cycles, then 1,100: every demand fill event's latency from the
       memory latency to 64 cycles more; every first hit's latency (the stored 10-bit fill
       latency) in the same bounds (600), exactly 1,023 (1,100, the field saturated); the training that uses them (timely-request times) and every
       candidate against the model
     - first hits 10 a phase, history entries skipped as newer than the timely time
     - passes: ``top_vahint_latency`` (first-hit latencies 605 to 615 cycles with a
       600-cycle memory, 1,023 with 1,100), ``top_vahint_latency_client`` (611 to 633;
       1,023)
   * - ``top_perf_vahint``
     - the cross-page kernel (``dv/tests/cases/gib_vahint_kernel.svh``): streams with
       PC-local strides through virtual pages mapped to scattered physical pages, run with
       ENABLE 0 and no hints (the page-limited prefetcher) and with ENABLE 1 and the hints of
       pages v and the next sent before the first access to v, window 0 over the pool;
       demand misses are the memory reads that are not prefetch reads; accuracy =
       ``PF_USEFUL / (PF_USEFUL + PF_USELESS)``
     - demand misses at least 25 % fewer than page-limited, accuracy at least 70 % (both
       configurations checked against the same figures)
     - fails (known failing): ``top_perf_vahint`` 4,568 to 4,157 demand misses, 9.0 %, at
       100 % accuracy; ``top_perf_vahint_wide`` (strides 5 to 13 lines, 48 pages a stream)
       2,803 to 2,143, 23.5 %, at 100 %; smallest: ``top_perf_vahint_client`` 1,920 to 1,833,
       4.5 %, at 97.6 %, ``top_perf_vahint_wide_client`` 525 to 444, 15.4 %, at 98.3 %

Each test runs in both configurations (``top_<name>`` and ``top_<name>_client``,
registered in ``dv/tests/mk/dvtop_vahint.mk``; unit tests in
``dv/tests/mk/pftb_vahint.mk``). Each rule of the model extension was checked for
sensitivity by running ``pf_vahint_client`` and ``pf_vahint_timing_client`` with one rule
changed (forward lookups one cycle later, reverse lookup one cycle later, no virtual deltas,
reverse lookup by the highest index, window limits exclusive, items dropped for no hint
counted at STOP too, the replacement pointer moving on an update in place, a flush applied
before an operation of the same cycle): every change made at least one of them fail.

Weaknesses: the kernel's footprint does not exceed the cache, so few prefetched lines are
evicted unused and ``PF_USELESS`` stays near 0 (the accuracy is 100 % in every run; the share
of installed prefetched lines a demand used is printed beside it); ``ENABLE`` changes under
traffic only twice a unit run and never at the top level; the windows are never changed
under traffic (the chapter leaves that to software); fill latencies above 1,023 cycles are
only checked to read as 1,023 (the field's limit in the chapter).

Register block unit tests
-------------------------

``tb_gib_regs`` (``dv/unit/regs/``) runs the register block ``gib_regs`` alone, in both
shipped configurations, with ``pclk`` and ``clk`` asynchronous, against the reference model
``gib_ref_regs`` (``dv/model/gib_ref_regs.sv``), written from the register map and the
access, timing and update rules of :doc:`registers`, never from the RTL. The bound checkers
of ``dv/assert/regs/`` and of the common cells are compiled in.

Environment:

- Clocks from plusargs: ``+pclk_ps`` and ``+clk_ps`` (periods in ps), ``+pclk_phase_ps``
  and ``+clk_phase_ps`` (delay of each clock's first edge). Both resets are asserted
  together and released each at an edge of its own clock.
- An APB4 requester of the testbench's own (any ``paddr`` and ``pstrb``, random ``pprot``,
  back to back or with idle cycles) returns each access's window: the ``clk`` cycles from
  its setup edge to its ``pready`` edge, which hold its execute cycle *E*. More than 16
  wait states is an error.
- Event drivers in ``clk`` drive, as the units would, error events (kinds 0 to 3 from the
  banks, 4 and 5 from the memory interface, one per source and cycle), the banks'
  performance pulses with random fill latencies, the prefetcher's five pulses and the power
  levels; a maintenance engine stand-in takes the command after a random delay, checks it
  against the parameters at the start, and completes it with random error and write flags;
  it holds new accesses while it completes, so that a completion falls in no access window
  (except in ``timing``, which places it on purpose). A monitor compares ``cfg_regs_t`` with
  the model in every ``clk`` cycle: outside a write it equals the model; during a write it
  changes at most once, in one edge, from the value before to the value after it.
- The model predicts ``pslverr`` (unmapped, misaligned, partial ``pstrb``, write to an RO
  register, refused maintenance start) and checks ``prdata`` = 0 with it. A read is
  accepted if some *E* in its window, and for values that a clear changed some clear cycle
  in the clear's window, gives the value read under the event timing rules; with no event
  near the windows the check is exact. ``timing`` checks the rules themselves, exactly.

.. list-table::
   :header-rows: 1
   :widths: 14 66 20

   * - Test (``+test=``)
     - Checks
     - Clocks (ns, ``pclk``/``clk``)
   * - ``reset``
     - every mapped register after reset against the model, and the constants the map
       states per configuration (identity, ``HWCFG0``, ``HWCFG1``, port weights, way
       enables, partition masks, interrupt enables); ``cfg_regs_t``, ``irq`` low, no
       maintenance command
     - 10/2; 7.3/2
   * - ``access``
     - every register with RW fields: all ones, zeros, random values read back with
       reserved bits 0; RO registers refuse writes and keep their value; W1P registers read
       0; ``MAINT_CMD`` with ``START`` = 0 stores any ``OP`` and ``KIND``; back to back and
       with idle cycles
     - 10/2; 7.3/2
   * - ``slverr``
     - every word offset of the 4 KiB window read, unmapped ones (holes included) written;
       each mapped offset at its three misaligned addresses; all 15 partial or empty
       ``pstrb`` values on every RW register; RO writes; ``START`` with ``OP`` 3 or
       ``KIND`` 5 to 7 and while ``BUSY``; no refused access changes anything
     - 10/2; 7.3/2; 3.1/2
   * - ``w1c``
     - ``IRQ_RAW`` set by each kind and by a completion; ``IRQ_STATUS`` = raw AND enable;
       writing 0 or other bits leaves a bit, writing 1 clears it; ``MAINT_STATUS``
       ``DONE``, ``ERROR``, ``WROTE`` cleared one by one, ``BUSY`` RO
     - 10/2; 7.3/2
   * - ``irq``
     - for each source alone: ``irq`` within four ``pclk`` cycles of the event, low within
       four after its enable is cleared (raw kept) and after the W1C; no ``irq`` from a
       disabled source; with the reset enables kinds 1, 2, 3, 5 raise ``irq``, 0 and 4 not
     - 10/2; 7.3/2; 3.1/2
   * - ``errlog``
     - per kind: first event logged (bank, way, word, syndrome, line address), second sets
       ``OVERFLOW`` only; counter and log clears apart; several sources in the cycle that
       fills an empty log (lowest source, ``OVERFLOW``, all counted); one kind's clear
       leaves the others; random events with clears while they run
     - 10/2; 7.3/2; 3.1/2
   * - ``perf``
     - snapshot of all twelve counters exact after quiet periods; clear alone keeps the
       snapshot; fill latencies near 65535 on every bank (sum past 2^32, ``PERF_HI``);
       snapshot-and-clear repeated under continuous pulses: the snapshots sum to every
       pulse driven
     - 10/2; 7.3/2
   * - ``cfg``
     - live registers change ``cfg_regs_t`` within their write, staged ones only at
       ``CFG_APPLY``, all staged fields in one edge; ``CFG_APPLY`` with bit 0 clear and a
       second apply change nothing
     - 10/2; 7.3/2
   * - ``maint``
     - every ``OP`` and ``KIND``: command fields at the engine equal the parameters at the
       start (reserved bits dropped), unchanged by later parameter writes; ``BUSY``,
       ``maint_cmd_valid`` until taken, start while ``BUSY`` refused; completion loads
       ``DONE``, ``ERROR``, ``WROTE`` and ``IRQ_RAW.MAINT_DONE``; the next start clears them
     - 10/2; 7.3/2
   * - ``pwr``
     - ``WAY_POWER`` and ``PWR_STATUS`` fields from random held levels (absent banks and
       ways read 0), then from levels changing while read
     - 10/2; 7.3/2
   * - ``random``
     - phases of random accesses of every kind (valid, refused, W1C, W1P, maintenance
       starts) with random events, pulses, levels and completions; after each phase every
       register exact and ``irq`` against the model
     - 10/2, 7.3/2, 3.1/2, 10/2 with ``clk`` phase 1.1, 10/1.82 (seeds 1, 3 to 7)
   * - ``preset``
     - a reset of ``pclk`` alone with no access in flight, with an enabled error logged
       and a command running: ``irq`` and ``pready`` low during it, ``irq`` back after it,
       every register kept, the command completes, accesses and events go on
     - 10/2; 7.3/2
   * - ``timing``
     - integer ratio: *E* at a constant offset from the setup edge (measured from live
       writes); one event at *E* + off around each boundary: ``IRQ_STATUS`` clear keeps
       *E* - 1 on (set wins), log clear *E* - 1 on, counter clear *E* - 2 on, a read sees
       logs and ``IRQ_RAW`` of *E* - 2, counters of *E* - 3, a snapshot holds *E* - 3, a
       counter clear keeps *E* - 2; a completion shows from *c* + 1 and survives a clear in
       its cycle; every live register and ``CFG_APPLY`` in *E* + 1, ``maint_cmd_valid`` from
       *E* + 1; ``irq`` two or three ``pclk`` edges after the ``clk`` irq register
     - 10/2 (both configurations), 8/2

Not covered at this level: the saturation of ``ERR_COUNT`` at 0xFFFFFFFF (covered at the
top level by ``top_err_sat*`` through a testbench deposit) and the 48-bit wrap of the
performance counters (out of reach of simulation time); a completion racing an access
outside ``timing``; a ``pclk`` reset during an access (not allowed by the chapter).

Status: registered in ``dv/tests/mk/regstb.mk`` as ``regs_<test>`` (main configuration,
10/2) and ``regs_<test>_client`` (smallest, 7.3/2 with a ``pclk`` phase of 1.3 ns), plus
``regs_random_p73``, ``regs_random_p31``, ``regs_random_p10_ph``,
``regs_random_p31_client``, ``regs_random_p10_client``, ``regs_irq_p31``,
``regs_slverr_p31``, ``regs_perf_p73``, ``regs_errlog_p31_client``, ``regs_timing``,
``regs_timing_client`` and ``regs_timing_p4``. All pass except ``regs_preset`` and
``regs_preset_client`` (in ``dv/tests/known_failing.txt``): the crossing checker
``gib_regs_cdc_chk`` reports a lost request at the first access after a reset of ``pclk``
alone, because its counts of launched and answered accesses reset with ``presetn`` while its
counts of taken and sent ones do not; with the checkers off the block passes every check of
the test.

Atomics and exclusives unit tests
---------------------------------

``tb_gib_atomic`` (``dv/unit/atomic/``) runs the ALU ``gib_atomic_alu``, a stand-alone
exclusive monitor ``gib_excl_monitor`` and the whole unit ``gib_atomic_unit`` of one
configuration, in both shipped configurations, against two reference models written from
:doc:`atomic` (Operations, Exclusive monitor, Pipeline and timing) and the AMBA AXI Protocol
Specification (section A7.2, Exclusive accesses; section A7.4, Atomic transactions), never
from the RTL. The bound checkers of ``dv/assert/atomic/`` (lock, unit, monitor) and of the
common cells are compiled in.

Reference models (``dv/model/``, classes that depend only on ``gib_pkg``, so that the bank
and top-level benches can include them once the unit is in the bank):

- ``gib_ref_atomic``: ``legal(atop, size, byte_first, byte_last)`` and ``compute(atop,
  size, byte_first, byte_last, line, wdata)``, which returns the new line, whether the line
  is written, whether a read return is sent, its data (the original line) and the B and R
  responses; an illegal form gives SLVERR on B and, except AtomicStore, on R with data zero,
  and no write. The arithmetic works on integers of 8\ *I* bits assembled from the target
  bytes in the atomic's byte order (sign extension for SMAX and SMIN), not on lanes.
- ``gib_ref_excl``: ``CFG.excl_entries`` entries; ``excl_read`` (arm: own entry, else lowest
  free, else the one armed longest ago), ``lookup`` and ``excl_write`` (armed only with the
  same line, first byte, last byte and size; a success disarms every entry of the line),
  ``write_seen`` (a performed write or atomic disarms the other masters' entries of the
  line) and ``invalidate``.

Environment: inputs are driven after the falling edge. The ALU checker expects every
``out_valid`` exactly three cycles after its ``in_valid`` with the model's line. Every
monitor pass is driven into both monitors (lookup in one cycle, update in the next); every
lookup is checked on both, and after every update the stand-alone monitor's valid entries
equal the model's (so the lowest-free choice is checked). A maintenance invalidate is driven
on the monitors' invalidate port, its line in one random way slot and random lines in the
other slots left disabled. The unit checker expects
``t1_hold`` at *c* + 4 and the whole-line write (data, set, way) at *c* + 6 of every
executed atomic whose lock was set at *c*, and neither at any other cycle.

.. list-table:: Tests (``+test=NAME``)
   :header-rows: 1
   :widths: 14 86

   * - Test
     - What it checks
   * - ``ops``
     - every AtomicStore and AtomicLoad operation x size (1 to 8 bytes) x endianness on
       every pair of ten edge values (0, 1, 2, all ones, all ones - 1, largest positive,
       most negative and the next, two patterns: ADD carry and wrap, SMAX/SMIN across the
       sign, equal values), at the first, the last and a random aligned offset, random
       bytes around the target in line and write data
   * - ``examples``
     - every worked example of :doc:`atomic` (Worked examples): the model against the listed
       bytes, then the ALU against the model
   * - ``compare``
     - AtomicCompare of 2 to 32 bytes at every legal ``byte_first`` (multiple of *I*):
       match, mismatch in a random, the first and the last byte, and swap value equal to
       the compare value
   * - ``swap``
     - AtomicSwap of 1 to 8 bytes at every aligned offset, random and all-zero/all-one
   * - ``illegal``
     - ``chk_legal`` of the unit for every ``atop``, ``size`` and ``byte_first`` with four
       ``byte_last`` values each and random other header fields, against ``legal``; the
       model's SLVERR, no-write answer of every illegal form
   * - ``random``
     - 4,000 random legal atomics of every kind at the ALU's highest rate (one every three
       cycles, random gaps), edge and equal operands, half the compares matching
   * - ``unit``
     - 1,500 atomics through ``gib_atomic_unit`` with the bank's T3/T4/D2 protocol: every
       cycle ``lk_hit`` (locked from *c* + 1 to *c* + 6), ``lk_free`` (fewer than
       ``LOCK_ENTRIES`` held and no lock set in the two previous cycles), ``vx_ways`` of a
       random set and ``fa_failed``; 80 % executed (new line, set and way at *c* + 6), 10 %
       not performed at D2, 10 % cancelled at T4 (no write); random write strobes; ``busy``
       low at the end. Release edges the chapter leaves open are not checked
   * - ``unitnc``
     - ``unit`` without T4 cancels
   * - ``excl``
     - arm and single success; size, length, address, line, ID and port mismatch fail and
       keep the entry; disarm by another ID and by the same ID on another port; own write
       keeps; another master's successful exclusive write disarms, a failed one does not;
       re-arm rewrites; maintenance invalidate; a full monitor replaces oldest first (a
       re-armed entry is young); a freed middle entry is the one refilled
   * - ``exclrnd``
     - 3,000 random passes (exclusive read, exclusive write, write or atomic, invalidate,
       lookup) over three ports, four IDs and four lines, both outcomes of exclusive writes
       at least 5 % each

Not covered at this level: the atomic fetch table (``fa_alloc_en``, ``fr_*``, ready and
failed entries, ``fa_failed``), ``lock_release`` and ``busy`` cycle by cycle, the ECC and
memory error outcomes and the response counts (bank level, ``gib_atomic_rsp_chk``), and
``LOCK_ENTRIES`` other than 2, the cross-bank arm event (out) and clear (in) of the monitor,
whose inputs are held idle (one bank; the top-level exclusive tests and the monitor
checker's assertions cover them), and an invalidate of several lines in one pass. The
model's ``compute`` results for read return data and
responses are checked only on the model here (the ALU returns no data); they become checks
when the bank and top-level benches use the model.

Status: registered in ``dv/tests/mk/atomtb.mk`` as ``atomic_<test>`` (main configuration,
seed 1) and ``atomic_<test>_client`` (smallest, seed 2), plus ``atomic_random_s3``,
``atomic_random_s4``, ``atomic_random_s5``, ``atomic_unit_s3``, ``atomic_unit_s4``,
``atomic_exclrnd_s3`` and ``atomic_exclrnd_s4`` (seeds 4 in the smallest configuration).
All pass except ``atomic_unit``, ``atomic_unit_client``, ``atomic_unit_s3`` and
``atomic_unit_s4`` (in ``dv/tests/known_failing.txt``): after a lock whose pass is
cancelled at T4 (``t4_cancel`` one cycle after ``lk_set_en``), ``lk_free`` is high two
cycles after that T3, where :doc:`atomic` (Ports of ``gib_atomic_unit``; Decision
(atomics three cycles apart)) keeps it low in the two cycles after any lock was set; every
other check of those tests passes, and ``atomic_unitnc`` passes. Each model rule was also
broken on purpose once (byte order of the arithmetic, signed compare, compare swap half,
swap bytes, compare size range, oldest-first replacement, own-write keep, size match): each
break made its directed test fail.

Power and quiesce controller unit tests
---------------------------------------

``tb_gib_pwr_ctrl`` (``dv/unit/pwr/``) runs ``gib_pwr_ctrl`` of one configuration, in both
shipped configurations, between behaviour models of its neighbours, against a reference model
written from :doc:`power` (Clock gates, Retention, Way power, Q-channel) and the AMBA Low Power
Interface Specification, Arm Q-Channel and P-Channel Interfaces (chapter "Q-Channel
interface"), never from the RTL. The bound checkers of ``dv/assert/pwr/`` and of the common
cells are compiled in, and the Q-channel agent ``gib_qch_agent`` (``dv/agents/``) drives QREQn
and checks the device's handshake rules.

Behaviour models (modules, one per file):

- ``gib_pwr_tb_front``: the ports and the request crossbar. A request posted to a port waits
  (``port_req_waiting``, ``busy``) until ``hold`` is low; after the handshake in cycle 0 the
  port raises ``wake[b]`` in cycle 1 (or cycle 2, or not at all, per port) and the crossbar
  presents the flit in cycle 3, the architecture's latency budget, with eight input queue
  credits per bank; ``inflight`` is high from the cycle after the handshake until the bank
  reports the transaction done. Prefetch requests are taken with a random ready.
- ``gib_pwr_tb_bank``: one bank on its own gated clock only: takes flits and maintenance
  operations at its edges, works a random number of its cycles, leaves writes dirty, runs a
  tag sweep after reset, registers ``idle`` and ``clean`` one edge behind its state, pulses
  credit, done and prefetch events only while not idle.
- ``gib_pwr_tb_pf``: the prefetcher on ``pf_gclk``: takes events, works, presents prefetch
  requests (valid held until ready), registered ``idle``.
- ``gib_pwr_tb_maint``: the maintenance engine and the register block's command valid:
  software commands taken while ``maint_hold`` is low (``maint_busy``, one clean operation),
  and the quiesce clean by the four-phase ``q_clean_req`` / ``q_clean_done`` handshake, one
  clean operation per bank.

Reference model and monitor (classes): ``gib_pwr_tb_model`` models the idle counters and gate
enables, the QREQn synchronizer, the sequencer, the Q-channel state machine with QACCEPTn and
QDENY, the long-idle and wake counters, QACTIVE and the way power register cycle by cycle.
``gib_pwr_tb_mon`` samples every input at the falling edge, counts the edges of every gated
clock output (``bank_gclk[b]``, ``pf_gclk``) and compares them with the model's enables, and
compares ``retain``, the port holds, ``maint_hold``, ``q_clean_req``, QACCEPTn, QDENY, QACTIVE,
``Q_STATE`` and ``way_power_en`` every cycle. The Q-channel side is compared from the first
Q_RUN after each reset (the reset exit is checked by the ``reset`` test). Without the model the
monitor checks that every flit, maintenance operation and prefetch event presented is taken by
its unit (no edge lost to a closed gate) and that every cycle in which a unit has work is
followed by an edge of its clock, and measures per gate the cycles from the unit's last
activity to the first cycle without an edge.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Test
     - Content
   * - ``cg_idle``
     - per bank and for the prefetcher at the default setting: prints the cycles from the
       last activity to the gate closing, fails above 16 (requirements, power timing); long
       jobs (gate never closed while the unit works); ``cg_idle_cycles`` 0, 1 (act as 2)
       and 20 against the model
   * - ``cg_wake``
     - the latency budget table of :doc:`power` (Early wake and the latency budget): with the
       bank gated, no edge at the end of cycles 0 and 1, edges at the end of cycles 2, 3 and
       4, flit taken at the end of cycle 3; with the wake one cycle late and with no early
       wake the flit's own edge is still delivered
   * - ``cg_off``
     - ``cg_enable`` clear: an edge in every cycle with traffic and idle; quiesce still
       closes every gate and its exit reopens them; gating on again closes them
   * - ``ret``
     - long-idle retention after ``ret_idle_cycles``; a request in retention waits held,
       no bank edge and no acceptance for ``ret_wake_cycles`` + 1 cycles after ``retain``
       falls, acceptance in the first cycle without hold (wake times 16, 3, 0); exits by a
       maintenance command and by clearing ``ret_enable``
   * - ``q_accept``
     - accept on a clean idle cache: prints the cycles from QREQn low to QACCEPTn low, fails
       above 64 (requirements, power timing), with ``q_clean_first`` clear and set and with a
       gate still counting; Q_STOPPED holds, retains and stops the clocks; exit takes
       ``ret_wake_cycles`` + 6 or + 7 cycles (:doc:`power`, Exit)
   * - ``q_deny``
     - ``q_deny_pending`` set and a request waiting during the drain: QDENY, request served in
       Q_DENIED, Q_CONTINUE back to Q_RUN, accept afterwards; policy clear: accept with the
       request kept waiting (QACTIVE high) and served after the exit
   * - ``q_active``
     - QACTIVE low when idle, high in the cycle a request waits, while work is in flight,
       with a request at a held port in Q_STOPPED and with a maintenance command
   * - ``q_clean``
     - ``q_clean_first`` with a dirty cache: the clean handshake with the engine stand-in,
       QACCEPTn only after ``q_clean_done``, every bank clean in Q_STOPPED; policy clear keeps
       the dirty lines; quiesce from long-idle retention wakes and cleans first
   * - ``reset``
     - reset in Q_RUN, Q_REQUEST, Q_STOPPED, Q_EXIT, Q_DENIED, Q_CONTINUE, long-idle retention
       and its wake time: QACCEPTn and QDENY low, Q_STOPPED, gates open and ``retain`` low in
       reset; Q_STOPPED for three cycles after it; with QREQn low the device stays stopped and
       QACCEPTn rises 4 to 5 cycles after QREQn rises
   * - ``random``
     - 30,000 cycles of random requests (random banks, reads and writes, early wake on time,
       late or missing), idle phases, maintenance commands, random settings (changed in
       Q_RUN with QREQn high), way power and ``way_off``, and a Q-channel controller that
       obeys the LPI rules, against the model every cycle

Status: registered in ``dv/tests/mk/pwrtb.mk`` as ``pwr_<test>`` (main configuration, seed 1)
and ``pwr_<test>_client`` (smallest, seed 2), plus ``pwr_random_s3``, ``pwr_random_s5``
(main) and ``pwr_random_s4_client``, ``pwr_random_s6_client``.

Points the specification leaves open, as the model reads them: the long-idle counter is the
count of idle cycles before the current one, so the holds rise when it has reached
``ret_idle_cycles`` in an idle cycle (``ret_idle_cycles`` + 1 idle cycles); ``deny`` is taken
in the QHOLD cycle that sees the waiting request (Q_DENIED in the next cycle); ``maint_hold``
equals the sequencer's hold (low in the Q_STOPPED that follows reset). Not covered: ``test_en``
(scan), the asynchronous timing of QREQn (it is driven on clock edges), way shutdown and
power-up sequences of a real engine (``way_off`` is driven at random), and the stopping of
``clk`` in Q_STOPPED.

Maintenance engine unit tests
-----------------------------

``tb_gib_maint`` (``dv/unit/maint/``) runs ``gib_maint_engine`` of one configuration, in both
shipped configurations, between a register-block command driver, one bank model per bank on
its ``gib_maint_if`` and a power controller model, against a reference model written from
:doc:`maint` (Commands and their operations, Range split, Engine timing, Completion, error and
lines written back, Way power, Quiesce clean, Throughput), never from the RTL. The bound
checkers of ``dv/assert/maint/`` are compiled in.

Bank model: takes one operation at a time (``req_ready`` = no operation held), answers with
one ``done_valid`` after a programmable delay (0 extra cycles for a line or set and way
step; a sweep or shutdown one set a cycle, ``sets_per_bank`` cycles; a power-up two cycles a
set), with ``req_ready`` back in the cycle after ``done_valid`` or after a programmable
stall. It keeps a line image (valid, dirty, poisoned, tag for every set and way, and the ways
that are off) and runs each operation on it with the meaning of clean, invalidate and
clean-invalidate of :doc:`maint`; ``did_write`` is set when a dirty line is written back,
``error`` when a written-back line is poisoned or when the bank is told to force errors. A
power-up taken before ``way_pwr_on`` of its way has been high ``PWRUP_SETTLE`` + 2 cycles
(the settle count, the start pulse register, the presentation of Engine timing) is an error;
``waypwr`` prints the least power-on time seen (measured: 5 cycles). Power controller model: ``way_power_en`` = ``way_enable`` OR NOT ``way_off``,
registered, reaching ``way_pwr_on`` one cycle later plus a programmable lag.

Reference model: for each command, from the images and ``way_off`` before it, the
operations each bank must receive in order (a range: every line *a*, ``cmd_first`` <= *a* <=
``cmd_last``, once, to ``gib_pkg::bank_of(a)``, increasing; set and way: one to
``cmd_bank``; whole cache and quiesce clean: one sweep per bank; shutdown: one
clean-invalidate shutdown per bank, none for a way already off, refused with ``ERROR`` for
the last way on; power-up: one per bank, none for a way that is on; reserved ``KIND``: none,
``ERROR``), the flags (OR over the lines written back and the forced errors of the banks
given work) and ``way_off`` after it. Unused request fields must be zero; the ``op`` of a
power-up, which :doc:`maint` does not fix, is not compared.

Scoreboard, at every ``done``: the flags; every bank's operations against the model (count,
order, fields), each completed before ``done``; ``done`` exactly 3 cycles after the slowest
bank's last completion (2 cycles after the take for a command with no operation); with ready
banks, the first operation presented 3 cycles (single) or 4 cycles (range) after the take;
every bank image against the model's; ``way_off``; ``busy`` from the cycle after the take to
``done`` and low the cycle after; ``cmd_ready`` never high while ``busy``, ``maint_hold`` or
``q_clean_req`` and back within 2 cycles after ``done``; no bank operation between commands;
no ``done`` without a software command. The command fields are scrambled after the take.

.. list-table:: Tests (``+test=NAME``)
   :header-rows: 1
   :widths: 14 86

   * - Test
     - What it checks
   * - ``range``
     - clean, invalidate and clean-invalidate by range on clean, dirty and poisoned lines:
       empty ranges, one line (each bank), short ranges in one group and across groups, a
       long range (1,500 lines per bank), random ranges
   * - ``rangeedge``
     - ranges ending at the last line 0x3_ffff_ffff (no wrap), starting at line 0, starting
       and ending at every offset of a group, first > last at the top (empty), the top 4,096
       lines
   * - ``setway``
     - every operation by set and way, corner sets and ways of every bank, then random ones
       with random bank delays
   * - ``whole``
     - whole-cache operations on full caches with dirty and poisoned lines, a clean of a clean
       cache, random bank delays (banks finishing in different cycles)
   * - ``wayshut``
     - shutdown with dirty lines (whatever ``OP``), shutdown of a way already off, every way
       but one shut down, refusal of the last way, power-up of a way that is on, every way
       powered up again
   * - ``waypwr``
     - the power handshake: shutdown with ``way_enable`` clear drops the power; power-up
       waits for ``way_pwr_on`` plus ``PWRUP_SETTLE`` with 0 to 8 cycles of extra power lag;
       no power-up operation while the power is withheld
   * - ``quiesce``
     - quiesce clean request/done: one clean sweep per bank, ``q_clean_done`` after every
       bank completed, held while ``q_clean_req`` stays high, lowered after it, no ``done``;
       a request during a command starts after its ``done``; ``maint_hold`` blocks a queued
       command, not the clean
   * - ``flags``
     - ``ERROR`` and ``WROTE`` collected only from the banks the command used (a forced-error
       bank), from dirty and poisoned lines per operation, reserved ``KIND`` values
   * - ``b2b``
     - queued commands of every kind, each taken within 2 cycles of the previous ``done``
   * - ``busy``
     - a command offered while one runs is taken only after its ``done``; ``maint_hold``
   * - ``rangerate``
     - with single-cycle banks a range runs one line every 2 cycles per bank; prints the
       range time
   * - ``sweeptime``
     - whole-cache clean of a clean cache with banks sweeping one set a cycle and no added
       delay: measured and printed, fails above ``sets_per_bank`` + 8 cycles (measured: 262
       cycles for 256 sets, 70 for 64)
   * - ``random``
     - 400 random commands of every kind with random bank delays, stalls, forced errors,
       ``maint_hold`` pulses, power lag (0 to 2 extra cycles), ``way_enable`` and quiesce
       cleans

The scoreboard was checked against mutants of the engine (a range walker skipping the first
line of a group, the last one, the error flag ORed over unused banks, the written-back flag
of one bank only, ``PWRUP_SETTLE`` = 1); each is caught by ``range``, ``flags``, ``random``
or ``waypwr``.

The power-up waits only for ``way_pwr_on`` (Way power): when the way power reaches the banks
more than 2 cycles later than :doc:`maint` states and a power-up follows the shutdown of the
same way at once (``way_enable`` clear), the stale "on" of the shutting way can satisfy the
settle count before the power has dropped and risen again; ``random`` therefore keeps the
extra lag at 2 cycles or less and ``waypwr`` leaves the power time to fall.

Not covered at this level: ``STEPS`` above 1 (the engine is built with the default), a
``PWRUP_SETTLE`` other than 2, and the bank's own step unit (bank and top-level tests).

Status: registered in ``dv/tests/mk/mainttb.mk`` as ``maint_<test>`` (main configuration, seed
1) and ``maint_<test>_client`` (smallest, seed 2), plus ``maint_random_s3``,
``maint_random_s5`` (main) and ``maint_random_s4_client``.
