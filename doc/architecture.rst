Architecture
============

.. contents::
   :local:
   :depth: 2

Purpose and context
-------------------

Gibraltar-L2C is the shared level-2 cache of the firmware cluster of an SSD controller. In
the main configuration it holds 1 MiB in four banks of 16 ways and keeps up to 64 line
misses in flight. It sits between six requesters and one DRAM controller:

- four embedded firmware cores (slave ports 0 to 3), which send a 12-bit hash of the
  program counter of each access in ``AxUSER``;
- the mapping-table engine (slave port 4), which sends no program counter;
- host DMA (slave port 5), which sends no program counter;
- the DRAM controller, reached through one AXI4 master port with 64 read IDs, returning
  read data out of order.

Software configures the cache, starts maintenance and reads error logs and counters through
an APB4 slave port in its own clock domain; the SoC power controller quiesces the cache
through an AMBA Q-channel. Because the drive is idle most of the time, the cache gates its
own bank clocks, puts its RAMs into retention, can shut down ways at run time and hands off
to the power controller without losing a dirty line.

The cache is write-back and write-allocate. It is the point of coherence for its
requesters: the first release keeps no coherence with the requesters' own caches, which
software maintains.

Units and block diagram
-----------------------

.. code-block:: text

        6 x AXI4 slave ports (AXI5 atomics)                        AXI4 master to DRAM
                  |    ^                                                  ^    |
                  v    |                                                  |    v
   +------------------------+  (1)  +--------------+  (2)  +---------+  (5)  +-------------+
   | gib_port x NP          |------>| gib_req_xbar |======>|         |------>| gib_mem_if  |
   | burst split, slots,    |       | bank hash,   |<------|         |<------| master IDs, |
   | per-ID order, reorder  |       | WRR, credits |  (3)  |         |  (6)  | fill build, |
   | buffer, early wake     |       +--------------+       |         |       | write ledger|
   +------------------------+              ^               |         |       +-------------+
               ^                           | (7)           | gib_    |
               |                   +--------------+  (8)   | bank    |
               |                   | gib_pf       |<-------| x NB    |
               |                   +--------------+        |         |
               |        (4)        +--------------+  (4)   |         |
               +-------------------| gib_rsp_xbar |<-------|         |
                                   +--------------+        |         |
                                   +--------------+  (9)   |         |
                                   | gib_maint    |<------>|         |
                                   +--------------+        +---------+

   APB4 (pclk) --> gib_regs --> configuration to every unit; error events and counters back
   Q-channel   --> gib_pwr  --> bank and prefetcher clock gates, retention, way power, port
                                hold; idle, clean and busy back

   (1) line requests  (2) credited bank requests  (3) credits  (4) read returns, write done
   (5) miss requests, writebacks  (6) fills, write done from memory  (7) prefetch requests
   (8) prefetch events  (9) maintenance operations and their completion

``NP`` is ``CFG.num_ports`` and ``NB`` is ``CFG.num_banks``. The units, with their RTL
folders:

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Unit
     - Folder
     - Function
   * - Port interface ``gib_port``
     - ``rtl/port/``
     - One per slave port. AXI4 channel registers, per-ID ordering tables for reads and
       writes, burst splitting into one line request per line, read reorder buffer with
       one read slot per line, a write collector of W beats and strobes per line and
       write slots that track each line until its write done,
       ordered merge of the responses of a burst that spans banks, early bank wake.
   * - Request crossbar ``gib_req_xbar``
     - ``rtl/xbar/``
     - Bank select by the XOR-fold hash, weighted round-robin per bank across ports,
       one credit counter per bank queue, prefetch requests at the lowest priority.
   * - Response crossbar ``gib_rsp_xbar``
     - ``rtl/xbar/``
     - Read returns and write done from the banks to the ports; per-port arbitration.
   * - Bank ``gib_bank``
     - ``rtl/bank/``, ``rtl/data/``, ``rtl/mshr/``, ``rtl/victim/``
     - One per bank. Credited input queue, four-stage tag pipeline (T1 tag read, T2
       parity check and compare, T3 hit, way select and hazards, T4 partition-masked
       pseudo-LRU and victim select), data array with SECDED and read-modify-write,
       MSHR file with secondary targets and merge buffers, victim buffer, replay queue,
       fill-response buffer, atomics and exclusives unit, dirty-line count.
   * - Memory interface ``gib_mem_if``
     - ``rtl/mem/``
     - Master AR per miss with ``ARID`` = global MSHR index, fill assembly per ID with
       out-of-order return, writebacks with ``AWID`` = global victim index, write
       response ledger, write-over-read priority past high water, memory error events.
   * - Prefetcher ``gib_pf``
     - ``rtl/pf/``
     - History ring with per-PC and per-page backward links and index tables, delta
       trainer, delta table, issue logic, prefetch queue, 16-entry prefetch buffer,
       accuracy throttle.
   * - Maintenance engine ``gib_maint``
     - ``rtl/maint/``
     - Clean, invalidate and clean-invalidate by address range, by set and way and for
       the whole cache; way shutdown and power-up; one operation per bank at a time.
   * - Power and quiesce controller ``gib_pwr``
     - ``rtl/pwr/``
     - Bank and prefetcher clock gates with idle counters, retention and way power,
       port hold, Q-channel state machine.
   * - Register block ``gib_regs``
     - ``rtl/regs/``
     - APB4 slave in ``pclk``, register file in ``clk`` behind a handshake synchronizer,
       error logs and counters, interrupt, performance counters.
   * - Top level ``gib_l2c_top``
     - ``rtl/top/``
     - Flat ports only; instantiates and connects the units; reset synchronizers.
   * - Common cells
     - ``rtl/common/``
     - FIFOs, register slices, arbiters, credit counter, RAM wrappers, clock gate,
       synchronizers, SECDED encoder and decoder (see :doc:`interfaces`).

Each bank contains the tag pipeline, the tag and data arrays, the MSHR file, the victim
buffer, the replay queue and the atomics and exclusives unit; the other units are single
shared instances. Unit boundaries are SystemVerilog interfaces with modports
(``rtl/if/``); the top level has flat ports only, with per-port signals in packed arrays
indexed by port number.

Configurations
--------------

A configuration is one value of the record ``gib_pkg::cfg_t``. Two are shipped, as named
constants of the package; there is one RTL source for both.

.. list-table:: The shipped configurations (every field of ``gib_pkg::cfg_t``)
   :header-rows: 1
   :widths: 30 16 16 38

   * - Field
     - ``datacenter_nvme`` (main)
     - ``dramless_client`` (smallest)
     - Meaning
   * - ``num_ports``
     - 6
     - 2
     - slave ports
   * - ``port_data_w``
     - 128
     - 64
     - slave data width
   * - ``mem_data_w``
     - 256
     - 64
     - master data width
   * - ``num_banks``
     - 4
     - 2
     - banks
   * - ``num_ways``
     - 16
     - 4
     - ways per set
   * - ``sets_per_bank``
     - 256
     - 64
     - sets in each bank
   * - ``mshrs_per_bank``
     - 16
     - 4
     - MSHRs in each bank
   * - ``mshr_demand_reserve``
     - 2
     - 2
     - MSHRs a prefetch may never take
   * - ``mshr_secondaries``
     - 4
     - 4
     - secondary targets merged per MSHR
   * - ``victims_per_bank``
     - 8
     - 2
     - victim buffer entries per bank
   * - ``victim_high_water``
     - 6
     - 2
     - occupancy at or above which writebacks win over reads
   * - ``num_partitions``
     - 8
     - 2
     - allocation partitions
   * - ``hist_entries``
     - 256
     - 32
     - prefetch history ring entries
   * - ``rslots_per_port``
     - 32
     - 8
     - read slots (lines) per port
   * - ``wslots_per_port``
     - 16
     - 4
     - write slots (lines) per port
   * - ``ids_tracked``
     - 16
     - 4
     - per-ID ordering table entries per port and channel
   * - ``bank_queue_depth``
     - 8
     - 4
     - bank input queue entries = credits
   * - ``replay_depth``
     - 20
     - 8
     - replay queue entries per bank (at least ``wdb_entries`` + 4)
   * - ``pf_queue_depth``
     - 8
     - 4
     - prefetch queue entries
   * - ``pf_buffer_depth``
     - 16
     - 16
     - prefetch buffer entries (fixed at 16)
   * - ``pc_port_mask``
     - ``0x0000000f``
     - ``0x00000001``
     - bit *p* set: port *p* carries a PC hash in ``AxUSER[11:0]``
   * - ``excl_entries``
     - 8
     - 2
     - exclusive monitor entries per bank
   * - ``dt_sets``
     - 64
     - 16
     - delta table sets
   * - ``dt_ways``
     - 4
     - 2
     - delta table ways

.. list-table:: Derived sizes (``gib_pkg`` functions)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Quantity
     - Main
     - Smallest
     - Function
   * - capacity
     - 1,048,576 B
     - 32,768 B
     - ``cfg_capacity_bytes``
   * - bank bits ``BB`` of the line address
     - 2
     - 1
     - ``cfg_bank_bits``
   * - set index bits ``SW``
     - 8
     - 6
     - ``cfg_set_w``
   * - tag bits
     - 24
     - 27
     - ``cfg_tag_w``
   * - tag entry width
     - 36
     - 39
     - ``cfg_tag_entry_w``
   * - slave beats per line
     - 4
     - 8
     - ``cfg_port_beats``
   * - master beats per line
     - 2
     - 8
     - ``cfg_mem_beats``
   * - MSHRs in total (outstanding line misses)
     - 64
     - 8
     - ``num_banks * mshrs_per_bank``

Selecting a configuration
~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit module takes two parameters, in this order:

.. code-block:: systemverilog

   parameter string         CONFIG = "datacenter_nvme",
   parameter gib_pkg::cfg_t CFG    = gib_pkg::cfg_by_name(CONFIG)

``gib_pkg::cfg_by_name`` returns ``CFG_DATACENTER_NVME`` for ``"datacenter_nvme"`` and
``CFG_DRAMLESS_CLIENT`` for ``"dramless_client"``; any other name returns a record with
zero ports. Each module calls ``gib_pkg::cfg_check(CFG)`` at elaboration and stops
elaboration with ``$fatal`` or ``$error`` when it returns 0, so an unknown name or an
illegal hand-made record never elaborates. A parent passes ``.CFG(CFG)`` to its children,
so the whole design sees one record. The top level ``gib_l2c_top`` has only the
``CONFIG`` string parameter and derives ``CFG`` as a ``localparam``; lint, tests,
elaboration, synthesis and layout select a configuration by name, e.g.
``-GCONFIG='"dramless_client"'``.

``cfg_check`` enforces, among others: 1 to 8 ports; slave width 64 or 128; master width
64, 128 or 256; powers of two for banks (at most 4), ways (2 to 16), sets (16 to 1024),
MSHRs (2 to 16), victim entries (at most 8), partitions (at most 8) and history entries
(at least 8); a demand reserve smaller than the MSHR count; 1 to 4 secondaries; a high
water mark between 1 and the victim count; that ``{bank, entry}`` of both MSHRs and
victim entries fits the 6-bit master ID; 2 to 64 read slots and 2 to 32 write slots; a
prefetch buffer of exactly 16; a PC port mask within the port count.

Address fields and the bank hash
--------------------------------

The physical address is 40 bits. ``address[5:0]`` is the byte within the line and
``la = address[39:6]`` is the 34-bit line address. With ``BB = cfg_bank_bits`` and
``SW = cfg_set_w``:

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Field
     - Definition
     - Main
     - Smallest
   * - byte in line
     - ``address[5:0]``
     - ``address[5:0]``
     - ``address[5:0]``
   * - bank field (hashed)
     - ``la[BB-1:0]``
     - ``address[7:6]``
     - ``address[6]``
   * - set index
     - ``la[BB+SW-1:BB]``
     - ``address[15:8]``
     - ``address[12:7]``
   * - tag
     - ``la[33:BB+SW]``
     - ``address[39:16]``
     - ``address[39:13]``

The bank number is a reversible XOR fold of the whole line address, exactly as
``gib_pkg::bank_of`` computes it:

.. code-block:: text

   bank[j] = XOR of la[i] over every i in 0..33 with (i mod BB) == j,    for 0 <= j < BB

   main     (BB = 2): bank[0] = la[0] ^ la[2] ^ la[4] ^ ... ^ la[32]
                      bank[1] = la[1] ^ la[3] ^ la[5] ^ ... ^ la[33]
   smallest (BB = 1): bank[0] = la[0] ^ la[1] ^ ... ^ la[33]   (parity of the line address)

that is, bit *j* of the bank number is the XOR of every line address bit whose index is
congruent to *j* modulo ``BB``; equivalently, the low ``BB`` bits of ``la`` XOR every
``BB``-bit group of ``la`` above them. With one bank (``BB`` = 0) the bank number is 0.
The set index and tag are plain bit fields and do not depend on the hash.

The hash is reversible because the bits it folds into the bank field (``la[33:BB]``) are
exactly the bits that the set and tag keep. ``gib_pkg::line_of`` rebuilds the address
from a stored tag, the set and the bank number:

1. ``la' = (tag << (BB+SW)) | (set << BB)`` (bank field zero);
2. ``fold[j]`` = XOR of ``la'[i]`` over ``i >= BB`` with ``i mod BB = j``;
3. ``la[j] = bank[j] XOR fold[j]`` for ``j < BB``; the other bits are those of ``la'``.

So the victim buffer, the writeback path and maintenance by set and way always recover
the exact line address, and two different line addresses never share a bank, set and tag.

Worked example, main configuration (``BB`` = 2, ``SW`` = 8), address ``0x12_3456_7890``:

- ``la = 0x0_48D1_59E2``; set = ``la[9:2]`` = ``0x78``; tag = ``la[33:10]`` =
  ``0x123456``.
- The 2-bit groups of ``la`` from the top are, per hex digit ``0 4 8 D 1 5 9 E 2``:
  ``00 00 | 01 00 | 10 00 | 11 01 | 00 01 | 01 01 | 10 01 | 11 10 | 00 10``; their XOR is
  ``00``, so the line lives in bank 0.
- Rebuilding: ``la' = 0x123456 << 10 | 0x78 << 2 = 0x0_48D1_59E0``; the fold of
  ``la'[33:2]`` is ``10``; ``la[1:0] = 00 XOR 10 = 10``, giving ``0x0_48D1_59E2`` again.

Consecutive lines ``0x000``, ``0x040``, ``0x080``, ``0x0C0``, ``0x100``, ``0x140``,
``0x180``, ``0x1C0`` map to banks 0, 1, 2, 3, 1, 0, 3, 2, and the page-strided lines
``0x0000``, ``0x1000``, ``0x2000``, ``0x3000`` map to banks 0, 1, 2, 3, so both sequential
and page-strided streams use every bank.

Worked example, smallest configuration (``BB`` = 1, ``SW`` = 6), same address:

- ``la = 0x0_48D1_59E2``; set = ``la[6:1]`` = ``0x31``; tag = ``la[33:7]`` =
  ``0x91A2B3``.
- The bank bit is the parity of all 34 bits of ``la``. ``la`` has 14 bits set, so the line
  lives in bank 0. Address ``0x1000`` (``la = 0x40``, one bit set) lives in bank 1.
- Rebuilding: ``la' = 0x91A2B3 << 7 | 0x31 << 1 = 0x0_48D1_59E2`` with bit 0 zero; the
  parity of ``la'[33:1]`` is 0; ``la[0] = 0 XOR 0 = 0``.

The tests check ``bank_of``/``set_of``/``tag_of`` against ``line_of`` on random addresses
in both configurations.

Read-hit latency budget
-----------------------

The read-hit latency is at most 10 cycles from the AR handshake (cycle 0) to the first R
beat valid (cycle 10), on an idle cache with clock gating enabled and the target bank's
clock already gated (its RAMs not in retention). Each unit owns a fixed share:

.. list-table:: Read hit, cycle by cycle
   :header-rows: 1
   :widths: 10 22 68

   * - Cycle
     - Unit
     - Work
   * - 0
     - ``gib_port``
     - AR handshake.
   * - 1
     - ``gib_port``
     - Burst split, read slot allocation in AR order, bank hash; early wake for the
       target bank (see :ref:`power-overview`).
   * - 2
     - ``gib_port`` → ``gib_req_xbar``
     - Line request ``req_o.valid`` from the port's output register (at the latest);
       crossbar arbitration, combinational from the port's registers, into its output
       register (the bank input register).
   * - 3
     - ``gib_bank`` T1
     - ``req_i.valid``; the empty input queue is bypassed; tag RAM address of every way.
   * - 4
     - ``gib_bank`` T2
     - Tags out of the RAMs; parity check and tag compare on all ways.
   * - 5
     - ``gib_bank`` T3
     - Hit and way select; hazard checks against MSHRs, victim buffer, locks, replay
       queue and older requests in T1 to T4.
   * - 6
     - ``gib_bank`` T4
     - Partition-masked pseudo-LRU update and victim select; data RAM address of the
       hit way (only that way's data RAM is enabled).
   * - 7
     - ``gib_bank``
     - Data RAM output; SECDED syndrome of the eight words.
   * - 8
     - ``gib_bank``
     - Correction of the first half line, loaded into the bank's output register at the
       end of the cycle.
   * - 9
     - ``gib_bank``, ``gib_rsp_xbar``, ``gib_port``
     - ``rd_ret_o.valid`` with the half that holds the read's first beat from the bank's
       output queue, for every burst shape (a WRAP burst that starts in half 1 gets half 1
       first); the other half of a whole-line read follows in cycle 10 at the latest. The
       response crossbar arbitrates and multiplexes combinationally,
       so ``port_rd_o.valid`` is high in the same cycle; the port writes its reorder
       buffer, bypassed at its head into its R output register.
   * - 10
     - ``gib_port``
     - First R beat: ``s_rvalid`` high.

Per unit: port 2 cycles (AR handshake to line request), request crossbar 1, bank 6 (request
to first half returned), response crossbar 0, port 1 (return to R beat): 2 + 1 + 6 + 0 + 1
= 10. A write's done response takes the same path back (bank, response crossbar, port).

The tag access is serial before the data access and only the hit way's data RAM is
enabled; this keeps a 16-way array within its power budget. Every unit boundary is
registered on the sending side, except the response crossbar, which is combinational
between the bank's output register and the port's input register. The figures of the
reference flow (a 32-bit add about 1.1 ns at the slow corner, a 64-bit add or magnitude
compare needing two stages at 2 ns) decide where a stage is split inside a unit; no split
may add a cycle to this budget.

Hit bandwidth
-------------

**Target.** With four ports issuing line reads spread over all banks, the R channels of
those ports carry at least 85 % of their peak: 4 ports x 16 bytes = 64 bytes a cycle peak,
so at least 54.4 bytes a cycle (0.85 lines a cycle) in total, measured over a window after
the first returns with ``RREADY`` held high.

**Argument.** A 128-bit port needs one line every four cycles (0.25 lines a cycle). The
path supports more than that at each stage:

- Port: one line request a cycle out (needs 0.25); a read return of 256 bits a cycle in
  (needs 0.5 transfers a cycle); back-to-back bursts on R with no bubble, because the
  reorder buffer is bypassed at its head and the next burst's first beat is ready when
  the previous burst's last beat leaves.
- Outstanding reads: by Little's law a port needs 0.25 lines a cycle times the loaded hit
  latency (about 12 cycles with queueing) = 3 lines in flight; the requester keeps at
  least four line reads outstanding per port, and the port has 32 read slots, so slots
  never limit hits.
- Request crossbar: each bank can take one flit a cycle; four ports offer 1 line a cycle
  in total, so each of four banks sees 0.25 flits a cycle on average, and the credited
  queue of eight absorbs the bursts of conflicts.
- Bank: one tag lookup a cycle; one data RAM read a cycle; the return of a line takes two
  transfers of 256 bits, so a bank returns at most 0.5 lines a cycle, twice its average
  load.
- Response crossbar: each port can receive one transfer a cycle from any bank; when two
  banks return to one port in the same cycle, one waits a cycle in its output register.

The remaining 15 % allows for bank and port conflicts of a random spread. The performance
test measures the figure; see :doc:`testplan`.

Miss bandwidth
--------------

**Target.** Streaming read misses against a memory with 150 cycles from AR handshake to
first R beat keep at least 24 bytes a cycle on the master R channel (75 % of its 32-byte
peak).

**Argument (Little's law).** 24 bytes a cycle is 0.375 lines a cycle. The number of lines
in flight equals throughput times the time each MSHR is held, and the main configuration
has 64 MSHRs, so each MSHR may be held at most 64 / 0.375 = 170.7 cycles. Memory takes
150 cycles plus one more for the second 256-bit beat; everything else must fit in about
15 cycles. The budget, from MSHR allocation to MSHR release:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Cycles
   * - MSHR allocated in T4; miss request registered toward the memory interface
     - 1
   * - memory interface: miss request taken, AR registered (``m_arvalid``)
     - 1
   * - memory: AR handshake to first R beat
     - 150
   * - second R beat of the line (256-bit master)
     - 1
   * - fill assembly register to ``fill_i.valid`` at the bank
     - 1
   * - fill through the bank pipeline at the highest input priority to the data RAM write
     - 4
   * - target responses queued in the fill-response buffer; MSHR released
     - 1
   * - margin for master AR or bank-input contention
     - 6
   * - **total hold per MSHR (at most)**
     - **165**

At 165 cycles, 64 MSHRs sustain 64 / 165 = 0.388 lines = 24.8 bytes a cycle. The MSHR is
released as soon as the fill has been written and its targets' responses are queued in
the fill-response buffer, not when those responses have drained to the ports, so port
backpressure does not lengthen the hold. Two further conditions are part of the
argument:

- Misses must spread over the banks, since each bank has only 16 MSHRs; the XOR-fold hash
  spreads sequential and page-strided streams evenly.
- The requesters must keep enough lines outstanding: 0.375 lines a cycle times the
  port-to-port miss latency (about 180 cycles) is about 68 lines, more than one port's 32
  read slots. The target is therefore measured with four ports streaming (128 slots), and
  every port has at least 24 read slots so that the ports are not the limit.

Prefetches are disabled for this measurement (demand misses only); with prefetching, the
demand reserve of two MSHRs per bank keeps prefetches from taking the last MSHRs.

RAM inventory
-------------

Each bank has, per way, one single-port tag RAM and one single-port data RAM, both of depth
``sets_per_bank``, through ``gib_ram_1p``. The wrapper maps an array of at least 32
words, or of more than 4,096 bits, onto the ASAP7 ``fakeram7_*``/``fakeram_*`` one-port
macros (``gib_ram_1r1w``: the ``fakeregfile_*`` macros) by tiling, and a buffer of fewer
than 32 words and at most 4,096 bits onto flops with enables.
**Decision (storage by shape).** A macro is used where its depth is used. The flow refuses
an array above 4,096 bits that is not a macro; below that, a buffer of a few wide words
(write data buffers, MSHR slots, the small reorder buffer of the smallest configuration)
stays in flops, since a 32-row register-file macro holding 4 words wastes most of its area
and a line-wide one needs a dozen macros whose address pins load one net; an array of 32
words or more (the pseudo-LRU state, the tag RAM) goes onto macros whatever its width. The
earlier limit of 511 bits put the smallest configuration's few-word line buffers on 123
``fakeregfile_32x46`` tiles. ``make synth`` lists every macro by wrapper instance.

.. list-table:: Arrays per configuration
   :header-rows: 1
   :widths: 26 20 14 14 12 14

   * - Array
     - Depth x width
     - Bits
     - Per bank
     - Total
     - Mapping
   * - Main: tag RAM, per way
     - 256 x 36
     - 9,216
     - 16
     - 64
     - macro
   * - Main: data RAM, per way
     - 256 x 576
     - 147,456
     - 16
     - 64
     - macro
   * - Main: pseudo-LRU state
     - 256 x 15
     - 3,840
     - 1
     - 4
     - macro
   * - Smallest: tag RAM, per way
     - 64 x 39
     - 2,496
     - 4
     - 8
     - macro
   * - Smallest: data RAM, per way
     - 64 x 576
     - 36,864
     - 4
     - 8
     - macro
   * - Smallest: pseudo-LRU state
     - 64 x 3
     - 192
     - 1
     - 2
     - macro

The main configuration therefore has 128 RAMs behind the wrapper: 64 data RAMs holding
9,437,184 bits (the 1 MiB of data with its check bits) and 64 tag RAMs holding 589,824
bits. The wrapper tiles each onto several platform macros (its header lists the shapes:
four macros per data RAM and two per tag RAM), 384 macro instances in all. The smallest
has its eight data RAMs and its tag RAMs as macros (64 words each). The
pseudo-LRU state is a tree of ``num_ways - 1`` bits per set in a 1R1W RAM (one read at T1
beside the tags, one write at T4 a cycle), with the updates still in T2-T4 forwarded to a
same-set read (:doc:`bank`, Pseudo-LRU).

Tiling is the wrapper's choice; for orientation, a 256 x 576 data RAM fits two
``fakeram7_256x256`` and one ``fakeram_256x64`` exactly, and a 256 x 36 tag RAM fits one
``fakeram_256x64`` or a ``fakeram7_256x34`` beside a narrow macro.

**Decision (tag entry layout).** A tag entry of ``cfg_tag_entry_w`` bits is, from bit 0:
tag (``cfg_tag_w`` bits), valid, dirty, prefetched (set by a prefetch fill, cleared by the
first demand access), fill latency (``TAG_LAT_W`` = 10 bits, saturating at 1,023 cycles;
:doc:`vahint`, Fill latency field), parity. Main: tag ``[23:0]``, valid 24, dirty 25,
prefetched 26, latency ``[36:27]``, parity 37. Smallest: tag ``[26:0]``, valid 27, dirty
28, prefetched 29, latency ``[39:30]``, parity 40. Parity is even over the whole entry: the parity bit is the XOR of
all other bits, so the XOR of a good entry is 0.

**Decision (data entry layout).** A data entry of 576 bits holds the eight 72-bit
codewords of the line in word order: word *w* (bytes ``8w`` to ``8w+7``) occupies bits
``[72w+71:72w]`` as ``{check[7:0], data[63:0]}``, the codeword order of
``gib_secded_enc``.

Other storage (informative; each unit's microarchitecture chapter sizes it): per port, a
read reorder buffer of ``rslots_per_port`` lines (main 32 x 512 bits) and write slots of
``wslots_per_port`` entries (each holds its write transaction's index: the line's data
and strobes travel in the flit, collected by the port's write collector); per bank, MSHR merge buffers,
the fill-response buffer, the victim buffer (main 8 lines), the replay queue
(``replay_depth`` flits); in the prefetcher, the history ring (``hist_entries``), the delta
table (``dt_sets`` x ``dt_ways``), the prefetch queue and buffer. Any of these above 511
bits that is built as a RAM goes through ``gib_ram_1p`` or ``gib_ram_1r1w`` and so onto
macros.

Prefetcher overview
-------------------

The prefetcher takes its training and issue rules from the paper "Hyperion: A Highly
Effective Page and PC Based Delta Prefetcher" (sections 2.2 and 4.1 to 4.5); its
microarchitecture chapter states where this design departs from the paper. In outline:

- Inputs are the banks' prefetch events (:doc:`interfaces`). A demand miss records the
  line and its access time in the history ring (``hist_entries`` entries), which links
  each entry backward to the previous entry of the same PC context and of the same 4 KiB
  page; small PC and page index tables hold each context's newest entry. Links carry a
  ring sequence number with a wrap bit, so a link to an entry the ring has since
  overwritten ends a walk.
- Training happens on a demand fill and on the first demand hit to a prefetched line: the
  latest timely request time is the access time minus the measured (or stored) fetch
  latency; the trainer walks both chains, skips entries newer than that time and records
  the deltas of the older ones.
- The delta table is one table of ``dt_sets`` x ``dt_ways`` entries whose sets are split
  between PC and page contexts by the paper's index transform; each entry has eight
  deltas with local counters and a total counter that halves all counters on saturation.
  Confidence is local over total, compared by cross multiplication; an entry delivers
  deltas only once its total is above half its maximum.
- Issue merges the PC and page deltas, orders them by confidence and issues up to eight
  per trigger: at or above ``pf_mru_thresh`` with MRU insertion, at or above
  ``pf_lru_thresh`` with LRU insertion, below it not at all. Targets outside the
  trigger's 4 KiB page are dropped.
- Per-epoch useful and useless counters, driven by the prefetched bit of each line, demote
  every prefetch to LRU insertion below ``pf_acc_lru_thresh`` and stop prefetching below
  ``pf_acc_stop_thresh``, with a recovery path (:doc:`interfaces`, ``gib_cfg_if``).
- The prefetch queue (``pf_queue_depth``) feeds the request crossbar; the 16-entry
  prefetch buffer keeps candidates that a full queue refused, is released by a demand hit
  to a line that was not prefetched, and when full accepts only MRU candidates, over its
  oldest entry.

Clock and reset domains
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 16 20 64

   * - Clock
     - Frequency
     - Logic
   * - ``clk``
     - 500 MHz
     - Everything except the APB4 slave: ports, crossbars, banks, memory interface,
       prefetcher, maintenance engine, power controller, register file.
   * - gated ``clk``
     - 500 MHz
     - One gated clock per bank and one for the prefetcher, each from a ``gib_clock_gate``
       in the power controller (outside the gated unit). ``test_en`` forces every gate
       open for scan.
   * - ``pclk``
     - 100 MHz
     - APB4 slave of the register block and the ``irq`` output. Asynchronous to ``clk``.

Crossings, all through the common cells:

- ``rst_n`` and ``presetn`` each pass through their own ``gib_reset_sync`` (asserted
  asynchronously, released synchronously after two edges of its clock). Every other flop
  uses the synchronised reset synchronously.
- An APB access crosses from ``pclk`` to ``clk`` as one word (write flag, address, write
  data, strobes, protection) through a ``gib_handshake_sync``; the register file's answer
  (read data, error) returns through a second ``gib_handshake_sync``; ``pready`` is
  raised when the answer arrives. An access therefore takes a few ``pclk`` cycles of wait
  states; APB is not on any performance path.
- ``irq`` is a level computed in ``clk`` from the interrupt status and enable registers,
  synchronised into ``pclk`` by a ``gib_sync_2ff`` and driven from a ``pclk`` flop.
- ``qreqn`` is synchronised into ``clk`` by a ``gib_sync_2ff`` (reset value 1).
  ``qacceptn``, ``qdeny`` and ``qactive`` are driven from ``clk`` flops (``qactive`` see
  below).

**Decision (reset of the two domains).** ``rst_n`` and ``presetn`` are asserted together
at power-on. A reset of only the ``pclk`` domain is allowed while no APB access is in
flight; a reset of only the ``clk`` domain is not supported (the APB side would wait for
an answer that never comes) and integration must not do it.

.. _power-overview:

Power features
--------------

**Bank and prefetcher clock gating.** A bank reports ``idle`` (registered) when its input
queue, tag pipeline, replay queue, MSHRs, victim buffer, fill-response buffer and output
registers are empty and no maintenance operation runs. The controller counts consecutive
idle cycles per bank and closes the bank's gate when the count reaches
``cg_idle_cycles`` (with ``cg_enable`` set). A bank is gated within 16 idle cycles at the
default setting. The gate opens again, in the same cycle (the gate's enable is
combinational in these causes), on:

- a port's early wake for the bank (``gib_pwr_port_if.wake``, raised from the port's
  bank decode of an accepted AR or AW, at the latest in cycle 1 of the hit budget);
- the bank's ``bank_req`` valid (a flit arriving, e.g. a prefetch), observed on the
  interface's monitor modport;
- a maintenance request to the bank.

Fills and write responses from memory cannot reach an idle bank, since it has no MSHR and
no victim entry in use. Every valid, credit and event-pulse output of a bank is low while
the bank is idle, so these outputs stay low while its clock is stopped.

The prefetcher has its own gate, closed after ``cg_idle_cycles`` cycles with no event
arriving and nothing queued, and opened by any prefetch event.

**Decision (gating defaults).** ``cg_enable`` resets to 1 and ``cg_idle_cycles`` to 8: an
idle bank is gated 8 cycles after its last activity plus the two registers of the idle
report and the gate's latch, at most 11 cycles, within the 16-cycle target.

**Retention.** With ``ret_enable`` set, a bank idle for ``ret_idle_cycles`` (after it has
been gated) enters retention: the controller raises ``retain`` on the bank's RAM wrappers
while its clock is gated. Quiesce also uses retention (below).

**Decision (retention exit).** Before the controller puts any bank into retention it
raises ``hold`` on every port and waits until no port is busy; while any bank is in
retention every port stays held. A port that has an AR or AW waiting (``busy``) starts the
exit: the controller lowers ``retain`` on every retained bank, waits ``ret_wake_cycles``,
lets the clocks run and drops ``hold``. ``ret_enable`` resets to 0, so the 10-cycle hit
latency holds at the default setting; with retention on long idle enabled, the first
access after retention pays ``ret_wake_cycles`` plus a few cycles.

**Way shutdown and power-up.** Software sheds ways through ``way_enable`` and the
maintenance engine: a way shutdown stops allocation into the way in every bank, waits for
the fills that target it, clean-invalidates it in every set, then the controller lowers
the way's ``way_power_en`` (contents lost). Power-up raises ``way_power_en``, and the bank
sweeps the way's tags to invalid (``init_busy``) before it allocates into it; the ports are
held while a sweep runs. After reset every bank sweeps all its tags the same way.

**Q-channel.** The controller implements the device side of the Q-channel of the AMBA Low
Power Interface Specification (chapter "Q-Channel interface"; states Q_RUN, Q_REQUEST,
Q_STOPPED, Q_EXIT, Q_DENIED, Q_CONTINUE). On ``qreqn`` falling it holds new port
acceptance, lets accepted transactions drain, and then, by ``q_clean_first``, either
cleans the whole cache first (banks whose dirty-line count is zero skip the sweep) or
keeps the dirty lines in retention. It lowers ``qacceptn`` once every bank is idle and the
chosen policy is complete. With ``q_deny_pending`` set, a request waiting at a port when
``qreqn`` falls makes it deny instead (``qdeny`` high). On a clean idle cache ``qacceptn``
falls within 64 cycles of ``qreqn``: two cycles of synchronizer, a few to hold the ports
and see every bank idle and clean, a few to enter retention, one output register.

**Decision (Q-channel reset and QACTIVE).** ``qacceptn`` and ``qdeny`` reset low. If
``qreqn`` is low when reset is released the device is in Q_STOPPED, and the exit begins
when ``qreqn`` rises; if ``qreqn`` is high the device sees Q_EXIT and raises ``qacceptn``
after the reset tag sweep, entering Q_RUN. ``qactive`` is the OR of a ``clk`` register
(a port busy, any bank not idle, any maintenance operation running) and the unregistered
OR of every port's ``s_arvalid`` and ``s_awvalid``, so that it rises when the SoC has
stopped ``clk``. This combinational path from the slave address channels to ``qactive``
is an integration constraint (it must be timed as an input-to-output path).
