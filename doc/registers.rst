Register block
==============

.. contents::
   :local:
   :depth: 2

This chapter is the register map of Gibraltar-L2C and the microarchitecture of the register
block ``gib_regs`` (``rtl/regs/``): the APB4 completer in ``pclk``, the crossing into
``clk``, the register file, the error logs and counters, the performance counters, the
interrupt and the command and status ports toward the maintenance engine, the power and
quiesce controller and the prefetcher. The software view (C header and driver) is in
``sw/``. The error cases that feed the logs are in :doc:`errors`; the configuration record
that the block drives is ``gib_pkg::cfg_regs_t`` (:doc:`interfaces`, Configuration:
``gib_cfg_if``).

**Decision (register block choices).** This chapter fixes the following, which the other
chapters leave open or state differently:

- One error log per error kind (six logs), each with its own counter, instead of one log
  for the ECC and tag kinds and one for the memory kinds (:doc:`errors`, Logs, counters
  and the interrupt): a kind's first event is never hidden by an earlier event of another
  kind.
- Configuration fields are live or staged (Configuration update point): the staged ones
  take effect together at a write of ``CFG_APPLY``.
- A refused maintenance start answers PSLVERR (access rule 5).
- The Q-channel state encoding of ``PWR_STATUS.Q_STATE``, the maintenance command kind
  encoding and the block's ports (Ports), including the prefetch buffer overflow pulse
  that the prefetcher's proposed boundary (:doc:`interfaces`) does not list.

Conventions
-----------

- Offsets are byte offsets from the base of the APB4 port (``paddr[11:0]``). Every
  register is 32 bits wide and 32-bit aligned.
- Bit ranges are written ``[msb:lsb]``. Bits not listed in a register's table are
  reserved: they read 0 and writes to them are ignored.
- Fields that are sized by the configuration (ways, banks, ports, partitions, set bits)
  are laid out at the widest size of any configuration (``gib_pkg::MAX_*``); the bits that
  a configuration does not have are reserved in it (read 0, writes ignored). The map
  itself (which offsets exist) is the same in every configuration.
- "Main" is the ``datacenter_nvme`` configuration, "smallest" is ``dramless_client``.
  Where a reset value depends on the configuration both are given.

Access types:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Type
     - Meaning
   * - RO
     - Read only. Hardware sets the value. A write to a register whose every field is RO
       is an error (PSLVERR, see below); RO fields inside a register that also has
       writable fields ignore writes.
   * - RW
     - Read and write. A read returns the last value written (or the reset value).
   * - W1C
     - Read; writing 1 to a bit clears it, writing 0 leaves it. Where hardware sets the
       same bit in the same ``clk`` cycle as the clear, the set wins (no event is lost).
   * - W1P
     - Write one to pulse: writing 1 starts the action named; the bit always reads 0 and
       writing 0 has no effect.

Access rules and errors
-----------------------

The completer implements the APB4 protocol (AMBA APB Protocol Specification, APB4,
chapters "Transfers" and "Operating States"): setup phase with ``psel`` high and
``penable`` low, then an access phase with ``penable`` high held until ``pready``. Every
access takes wait states (``pready`` low) while it crosses into ``clk`` and back; see
Latency below.

**PSLVERR.** An access ends with ``pslverr`` high, has no effect on any register, and (for
a read) returns ``prdata`` = 0, in exactly these cases:

1. Unmapped address: ``paddr`` is not the offset of a register in the map below (holes
   between registers included).
2. Misaligned address: ``paddr[1:0]`` is not ``2'b00`` (read or write).
3. Partial write: a write with ``pstrb`` other than ``4'b1111``. (For reads ``pstrb`` is
   ignored; APB4 requires it low.)
4. Write to a read-only register: a register whose every field is RO (marked "RO
   register" in the map).
5. Maintenance start refused: a write to ``MAINT_CMD`` with ``START`` = 1 while
   ``MAINT_STATUS.BUSY`` is 1, or with a reserved ``KIND`` value, or with ``OP`` = 3 (fetch
   and lock, :doc:`lockdown`) and a ``KIND`` other than 0. The write has no effect at all
   (no field of ``MAINT_CMD`` changes).

Every other access ends with ``pslverr`` low. ``pprot`` is ignored: every access is
allowed whatever its protection attributes (it does not cross into ``clk``). Reads have no
side effects: no register changes because it is read. A read of a W1P bit returns 0.

Latency
-------

An access is carried from ``pclk`` into ``clk`` as one word (write flag, ``paddr``,
``pwdata``, ``pstrb``) through one ``gib_handshake_sync``; it executes in one ``clk``
cycle, called its execute cycle *E*; the answer (read data, error flag) returns through a
second ``gib_handshake_sync``. The completer launches the request word in the setup
phase, or as soon as the request synchronizer is ready again after the previous access.
Measured in simulation (100 MHz ``pclk``, ``clk`` half-periods from 0.91 to 1.25 ns), an
access has four or five wait states: ``pready`` is high in the sixth or seventh ``pclk``
cycle, counting the setup cycle as the first, whether the access follows the previous one
at once (setup in the cycle after ``pready``) or after idle cycles. The exact number
depends on the phase of the two clocks and is not part of the contract; an access always
completes, with at most 16 wait states while both clocks run.

In the execute cycle *E*:

- A read returns the value the register holds in cycle *E* (before any write executed in
  the same cycle, of which there is none: one access executes at a time).
- A write updates the register at the ``clk`` edge that ends cycle *E*. A configuration
  field that takes effect immediately (class "live" below) is seen by the units from
  cycle *E* + 1.
- A W1P action starts at the edge that ends cycle *E*.

Event timing (all in ``clk``):

- An error event valid in cycle *c* is in its log and in ``IRQ_RAW`` from cycle *c* + 2,
  and in its counter from cycle *c* + 3.
- A performance event pulse in cycle *c* is in its live counter from cycle *c* + 3.
- ``irq`` follows ``IRQ_RAW`` AND ``IRQ_ENABLE``: a register stage in ``clk``, then a
  two-flop synchronizer into ``pclk``; ``irq`` changes two or three ``pclk`` edges after
  the ``clk`` register (cycle *c* + 3 for an error event valid in cycle *c*), so an
  enabled error event raises ``irq`` within four ``pclk`` cycles.
- A maintenance completion pulse (``maint_done``) in cycle *c* shows in
  ``MAINT_STATUS`` and ``IRQ_RAW`` from cycle *c* + 1.

So a read executed in cycle *E* sees exactly: in an error log and in ``IRQ_RAW``, the
events valid in cycle *E* - 2 or earlier; in an error counter and a live performance
counter, those valid in cycle *E* - 3 or earlier. Software cannot observe this window
(every access takes several ``pclk`` cycles); a testbench that compares against a model
cycle by cycle can.

Configuration update point
--------------------------

The configuration registers drive ``gib_pkg::cfg_regs_t`` on ``gib_cfg_if`` (``clk``
domain). Each field belongs to one of two classes:

- **Live**: ``part_way_mask``, ``port_weight``, ``pf_enable``, ``way_enable`` (and the
  feature ranges' fields: ``snoop.port_en``, ``snoop.timeout`` and the others of their
  chapters). A write
  takes effect in cycle *E* + 1, for every unit in the same cycle. The units allow these
  changes while traffic runs (a partition mask affects later allocations; a port weight
  later arbitration; ``way_enable`` only stops or allows allocation, see the way power
  sequence below).
- **Quasi-static (staged)**: ``pf_mru_thresh``, ``pf_lru_thresh``, ``pf_acc_lru_thresh``,
  ``pf_acc_stop_thresh``, ``pf_epoch``, ``cg_enable``, ``cg_idle_cycles``, ``ret_enable``,
  ``ret_idle_cycles``, ``ret_wake_cycles``, ``q_clean_first``, ``q_deny_pending``. A
  write goes to a staging register, which is what a read returns. The staged values are
  copied into ``cfg_regs_t`` all together, in one ``clk`` edge, by a write of 1 to
  ``CFG_APPLY.APPLY`` executed in cycle *E*: every unit sees every new staged value from
  cycle *E* + 1. That write is the update point. Until it, the units keep the previous
  values (after reset: the reset values, which are also the staging registers' reset
  values). Software applies thresholds and power settings while the prefetcher and power
  controller may be running; each unit samples these fields continuously, so a change
  applies from its next decision (next epoch comparison, next idle count, next quiesce
  request).

There is no way to read the applied value of a staged field; right after an apply it
equals the staged value read back.

Register map summary
--------------------

.. list-table::
   :header-rows: 1
   :widths: 12 24 8 56

   * - Offset
     - Name
     - Type
     - Function
   * - 0x000
     - ``ID``
     - RO
     - Identity
   * - 0x004
     - ``VERSION``
     - RO
     - Register map version
   * - 0x008
     - ``HWCFG0``
     - RO
     - Banks, ways, ports, partitions, set bits
   * - 0x00C
     - ``HWCFG1``
     - RO
     - MSHRs, victim entries, write data buffer entries, history bits
   * - 0x010
     - ``SCRATCH``
     - RW
     - Scratch register (no function)
   * - 0x040
     - ``CFG_APPLY``
     - W1P
     - Copy the staged configuration into effect
   * - 0x044
     - ``PORT_WEIGHT``
     - RW
     - Crossbar weight per port (live)
   * - 0x048
     - ``PF_CTRL``
     - RW
     - Prefetch enable (live)
   * - 0x04C
     - ``PF_THRESH``
     - RW
     - Prefetch confidence and accuracy thresholds (staged)
   * - 0x050
     - ``PF_EPOCH``
     - RW
     - Prefetch throttle epoch (staged)
   * - 0x054
     - ``CG_CTRL``
     - RW
     - Clock gating (staged)
   * - 0x058
     - ``RET_CTRL``
     - RW
     - Retention (staged)
   * - 0x05C
     - ``Q_POLICY``
     - RW
     - Quiesce policy (staged)
   * - 0x060
     - ``WAY_ENABLE``
     - RW
     - Way allocation and power enable (live)
   * - 0x070 + 4 *n*, *n* = 0 to 3
     - ``PART_WAY_MASK0`` to ``PART_WAY_MASK3``
     - RW
     - Allocation ways of partitions 2 *n* and 2 *n* + 1 (live)
   * - 0x080
     - ``MAINT_CMD``
     - RW, W1P
     - Maintenance command and start
   * - 0x084
     - ``MAINT_STATUS``
     - RO, W1C
     - Maintenance busy, done, error, lines written back
   * - 0x088
     - ``MAINT_FIRST_LO``
     - RW
     - Range: first line address, bits [31:6]
   * - 0x08C
     - ``MAINT_FIRST_HI``
     - RW
     - Range: first line address, bits [39:32]
   * - 0x090
     - ``MAINT_LAST_LO``
     - RW
     - Range: last line address (inclusive), bits [31:6]
   * - 0x094
     - ``MAINT_LAST_HI``
     - RW
     - Range: last line address (inclusive), bits [39:32]
   * - 0x098
     - ``MAINT_SETWAY``
     - RW
     - Set, way and bank of a set/way command; way of a way command
   * - 0x0A0
     - ``WAY_POWER``
     - RO
     - Ways shut down and way power enables
   * - 0x0A4
     - ``PWR_STATUS``
     - RO
     - Q-channel state; per-bank retention, tag sweep, idle, clean
   * - 0x0C0
     - ``IRQ_RAW``
     - RO
     - Interrupt raw status
   * - 0x0C4
     - ``IRQ_STATUS``
     - W1C
     - Interrupt status (raw AND enable); write 1 to clear
   * - 0x0C8
     - ``IRQ_ENABLE``
     - RW
     - Interrupt enables
   * - 0x0E0
     - ``ERR_CLEAR``
     - W1P
     - Clear error logs and error counters
   * - 0x100 + 0x10 *k*, *k* = 0 to 5
     - ``ERR_INFO(k)``
     - RO
     - Error log of kind *k*: valid, overflow, bank, way, word, syndrome
   * - 0x104 + 0x10 *k*
     - ``ERR_ADDR_LO(k)``
     - RO
     - Error log of kind *k*: line address bits [31:6]
   * - 0x108 + 0x10 *k*
     - ``ERR_ADDR_HI(k)``
     - RO
     - Error log of kind *k*: line address bits [39:32]
   * - 0x10C + 0x10 *k*
     - ``ERR_COUNT(k)``
     - RO
     - Error counter of kind *k* (32 bits, saturating)
   * - 0x200
     - ``PERF_CTRL``
     - W1P
     - Performance counter snapshot and clear
   * - 0x210 + 8 *i*, *i* = 0 to 11
     - ``PERF_LO(i)``
     - RO
     - Snapshot of performance counter *i*, bits [31:0]
   * - 0x214 + 8 *i*
     - ``PERF_HI(i)``
     - RO
     - Snapshot of performance counter *i*, bits [47:32]
   * - 0x380
     - ``VAH_CTRL``
     - RW
     - Virtual-address hints: ENABLE (reset 0), FLUSH, CNT_CLEAR (:doc:`vahint`)
   * - 0x384
     - ``VAH_STATUS``
     - RO
     - Valid hint table entries, table size, windows
   * - 0x388 + 8 *w*, *w* = 0 to 3
     - ``VAH_WIN<w>_BASE``
     - RW
     - DRAM window *w*: first page number [27:0], enable [31]
   * - 0x38C + 8 *w*
     - ``VAH_WIN<w>_LIMIT``
     - RW
     - DRAM window *w*: last page number [27:0]
   * - 0x3A8 to 0x3BC
     - ``VAH_CNT_INSERT``, ``VAH_CNT_INVAL``, ``VAH_CNT_REPLACE``, ``VAH_CNT_XPAGE``,
       ``VAH_CNT_NOHINT``, ``VAH_CNT_WINDOW``
     - RO
     - Hint and cross-page counters (32 bits, wrapping, live)
   * - 0x3C0 to 0x3D4
     - ``WB_CTRL``, ``WB_PARAM``, ``WB_HOLD``, ``WB_WAKE_LIMIT``, ``WB_STATUS``,
       ``WB_CNT_CTRL``
     - RW, RO, W1P
     - Write-back batching and DRAM self-refresh: enables (reset 0), batch level, eager
       interval, hold time, wake limit, status, counter clear (:doc:`wbatch`, Registers)
   * - 0x3D8 + 4 *i*, *i* = 0 to 9
     - ``WB_HELD`` to ``WB_SR_ENTRIES``
     - RO
     - Victims held, drains per trigger, eager cleans, full-buffer cycles, cycles with
       ``mem_sr_allow`` and ``mem_sr_active`` high, self-refresh entries (32 bits, wrapping)
   * - 0x400 to 0x41C
     - ``BW_CTRL``, ``BW_PERIOD``, ``BW_HOLD_THRESH``, ``BW_HOLD_STATUS``, ``BW_STATUS``,
       ``BW_PERIODS``, ``BW_CNT_CTRL``, ``BW_WR_OTHER``
     - RW, W1C, RO, W1P
     - Miss-bandwidth regulation: enable, cap, reserve, period, hold threshold and status,
       counters (:doc:`bwreg`, Registers)
   * - 0x440 + 8 *p*, 0x444 + 8 *p*, *p* = 0 to 7
     - ``BW_LIMIT(p)``, ``BW_PCTRL(p)``
     - RW
     - Maximum and minimum lines per period, enable and soft mode of partition *p* (live)
   * - 0x480 + 16 *p*, 0x484 + 16 *p*, 0x488 + 16 *p*
     - ``BW_RD_LINES(p)``, ``BW_WR_LINES(p)``, ``BW_HOLD_CYCLES(p)``
     - RO
     - Lines read, writebacks and held-back cycles of partition *p* (32 bits, wrapping)
   * - 0x300 to 0x350
     - ``LOCK_WAYS`` to ``LOCK_ERR_COUNT``
     - see :doc:`lockdown`
     - Way lockdown, lockdown fill, cache-as-RAM windows, their status and error log
       (:doc:`lockdown`, Registers; decoded by ``gib_regs_lock``)
   * - 0x500
     - ``SNP_CTRL``
     - RW
     - Snoop filter: coherence enable per coherent port (live, reset 0)
   * - 0x504
     - ``SNP_TIMEOUT``
     - RW
     - Snoop response limit in cycles (live, reset 0x1000)
   * - 0x508 to 0x514
     - ``SNP_SENT``, ``SNP_FILTERED``, ``SNP_BACKINV``, ``SNP_DIRTY``
     - RO
     - Snoop flits sent, shareable requests filtered, back-invalidations, responses with
       dirty data (32 bits, wrapping)
   * - 0x518
     - ``SNP_ERR_COUNT``
     - RO
     - Snoop errors of any kind (32 bits, saturating)
   * - 0x51C
     - ``SNP_ERR_LOG``
     - RO, W1C
     - First snoop error since VALID was cleared: VALID, kind, port
   * - 0x520, 0x524
     - ``SNP_ERR_ADDR_LO``, ``SNP_ERR_ADDR_HI``
     - RO
     - Line of the logged snoop error: address bits [31:6] and [39:32]

The registers 0x400 to 0x4FF are specified in :doc:`bwreg` (Registers); they live in
``gib_regs_bwreg`` and are live fields (seen by the units from *E* + 1). Every offset not in
this table is unmapped (PSLVERR). The error kind *k* is the value of
``gib_pkg::err_kind_e``: 0 ``ERR_ECC_CORRECTED``, 1 ``ERR_ECC_UNCORR``, 2
``ERR_ECC_UNCORR_VICT``, 3 ``ERR_TAG_PARITY``, 4 ``ERR_MEM_READ``, 5 ``ERR_MEM_WRITE``; so
for instance ``ERR_INFO(4)`` is at 0x140 and ``ERR_COUNT(5)`` at 0x15C. The
virtual-address hint registers 0x380 to 0x3BF are specified field by field in
:doc:`vahint` (Registers) and decoded by their own sub-module ``gib_regs_vahint``; every
word of that range is mapped (a write to ``VAH_STATUS`` or a counter is a write to a
read-only register). The regulation registers 0x400 to 0x4FF are specified in :doc:`bwreg`
(Registers) and decoded by ``gib_regs_bwreg``. The way lockdown
registers 0x300 to 0x350 are specified in :doc:`lockdown` (Registers) and decoded by
``gib_regs_lock``. The write-back batching registers 0x3C0 to 0x3FF are specified in
:doc:`wbatch` (Registers), decoded by ``gib_regs_wbatch``; every word of that range is mapped.
The snoop filter registers 0x500 to 0x5FF are specified in :doc:`snoop` (Registers) and below
(Snoop filter), decoded by ``gib_regs_snoop``; the offsets of that range not listed are
unmapped. The last mapped offset is 0x524 (``SNP_ERR_ADDR_HI``).

Identity
--------

``ID`` (0x000, RO register)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 14 10 64

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [31:0]
     - ``ID``
     - 0x4749424C
     - Constant: the characters "GIBL".

``VERSION`` (0x004, RO register)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 14 10 64

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [7:0]
     - ``MINOR``
     - 0
     - Register map minor version (compatible additions).
   * - [15:8]
     - ``MAJOR``
     - 1
     - Register map major version. ``VERSION`` reads 0x00000100.

``HWCFG0`` (0x008, RO register)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 16 14 58

   * - Bits
     - Field
     - Value main / smallest
     - Meaning
   * - [3:0]
     - ``NUM_BANKS``
     - 4 / 2
     - ``CFG.num_banks``
   * - [8:4]
     - ``NUM_WAYS``
     - 16 / 4
     - ``CFG.num_ways``
   * - [15:12]
     - ``NUM_PORTS``
     - 6 / 2
     - ``CFG.num_ports``
   * - [19:16]
     - ``NUM_PARTS``
     - 8 / 2
     - ``CFG.num_partitions``
   * - [27:24]
     - ``SET_BITS``
     - 8 / 6
     - log2 of ``CFG.sets_per_bank``

``HWCFG0`` reads 0x08086104 in the main configuration and 0x06022042 in the smallest.

``HWCFG1`` (0x00C, RO register)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 16 14 58

   * - Bits
     - Field
     - Value main / smallest
     - Meaning
   * - [4:0]
     - ``NUM_MSHRS``
     - 16 / 4
     - ``CFG.mshrs_per_bank``
   * - [11:8]
     - ``NUM_VICTIMS``
     - 8 / 2
     - ``CFG.victims_per_bank``
   * - [20:16]
     - ``NUM_WDB``
     - 16 / 4
     - ``CFG.wdb_entries``
   * - [27:24]
     - ``HIST_BITS``
     - 8 / 5
     - log2 of ``CFG.hist_entries``

``HWCFG1`` reads 0x08100810 in the main configuration and 0x05040204 in the smallest.

``SCRATCH`` (0x010, RW)
~~~~~~~~~~~~~~~~~~~~~~~

Bits [31:0], reset 0. No function: software may use it to test the bus.

Configuration
-------------

``CFG_APPLY`` (0x040, W1P)
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 14 10 64

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [0]
     - ``APPLY``
     - 0
     - Write 1: copy every staged field (``PF_THRESH``, ``PF_EPOCH``, ``CG_CTRL``,
       ``RET_CTRL``, ``Q_POLICY``) into ``cfg_regs_t`` in one ``clk`` edge (the update
       point, see above).

``PORT_WEIGHT`` (0x044, RW, live)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 16 16 54

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [4 *p* + 3 : 4 *p*], *p* = 0 to 7
     - ``WEIGHT_P``\ *p*
     - 1 for *p* < ``NUM_PORTS``, else 0
     - ``cfg_regs_t.port_weight[p]``: crossbar weight of port *p* (0 acts as 1). Ports
       at or above ``NUM_PORTS`` are reserved.

Reset value: main 0x00111111, smallest 0x00000011.

``PF_CTRL`` (0x048, RW, live)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 14 10 64

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [0]
     - ``PF_ENABLE``
     - 1
     - ``cfg_regs_t.pf_enable``: prefetcher on.

``PF_THRESH`` (0x04C, RW, staged)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Thresholds are fractions of 256 (see :doc:`interfaces`, ``cfg_regs_t``). Reset value
0x40B333CC.

.. list-table::
   :header-rows: 1
   :widths: 12 18 10 60

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [7:0]
     - ``MRU_THRESH``
     - 204
     - ``pf_mru_thresh``: confidence at or above which a delta issues at MRU.
   * - [15:8]
     - ``LRU_THRESH``
     - 51
     - ``pf_lru_thresh``: confidence at or above which (below the MRU threshold) a
       delta issues at LRU; below it, not issued.
   * - [23:16]
     - ``ACC_LRU_THRESH``
     - 179
     - ``pf_acc_lru_thresh``: epoch accuracy below which every prefetch is demoted to
       LRU insertion.
   * - [31:24]
     - ``ACC_STOP_THRESH``
     - 64
     - ``pf_acc_stop_thresh``: epoch accuracy below which prefetches stop.

``PF_EPOCH`` (0x050, RW, staged)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 14 10 64

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [15:0]
     - ``EPOCH``
     - 10000
     - ``pf_epoch``: epoch length in ``clk`` cycles of the throttle's useful and useless
       counters. Reset value 0x00002710.

``CG_CTRL`` (0x054, RW, staged)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 10 60

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [0]
     - ``CG_ENABLE``
     - 1
     - ``cg_enable``: bank and prefetcher clock gating on.
   * - [15:8]
     - ``CG_IDLE_CYCLES``
     - 8
     - ``cg_idle_cycles``: idle cycles before a gate closes.

Reset value 0x00000801.

``RET_CTRL`` (0x058, RW, staged)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 20 10 58

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [0]
     - ``RET_ENABLE``
     - 0
     - ``ret_enable``: retention on long idle.
   * - [15:8]
     - ``RET_WAKE_CYCLES``
     - 16
     - ``ret_wake_cycles``: cycles from ``retain`` low to the first clock edge.
   * - [31:16]
     - ``RET_IDLE_CYCLES``
     - 4096
     - ``ret_idle_cycles``: idle (gated) cycles before retention.

Reset value 0x10001000.

``Q_POLICY`` (0x05C, RW, staged)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 10 60

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [0]
     - ``CLEAN_FIRST``
     - 0
     - ``q_clean_first``: on a quiescence request clean every dirty line before
       accepting (1) or keep the dirty lines in retention (0).
   * - [1]
     - ``DENY_PENDING``
     - 0
     - ``q_deny_pending``: deny a quiescence request while a request waits at a port.

``WAY_ENABLE`` (0x060, RW, live)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 14 22 52

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [15:0]
     - ``WAY_EN``
     - one per way: main 0xFFFF, smallest 0x000F
     - ``cfg_regs_t.way_enable``: bit *w* allows allocation into way *w* and keeps its
       power. Bits at or above ``NUM_WAYS`` are reserved. Change it only in the way power
       sequence below.

``PART_WAY_MASKn`` (0x070 + 4 *n*, RW, live)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 16 24 48

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [15:0]
     - ``MASK_EVEN``
     - ways of the configuration if partition 2 *n* exists, else 0
     - ``part_way_mask[2n]``: ways partition 2 *n* may allocate into.
   * - [31:16]
     - ``MASK_ODD``
     - ways of the configuration if partition 2 *n* + 1 exists, else 0
     - ``part_way_mask[2n+1]``.

Partitions at or above ``NUM_PARTS`` and ways at or above ``NUM_WAYS`` are reserved. An
all-zero mask of a partition makes the banks fall back to every enabled way. Reset
values: main 0xFFFFFFFF in all four; smallest ``PART_WAY_MASK0`` = 0x000F000F, the others
0 (reserved).

Maintenance
-----------

The maintenance engine (``gib_maint``) runs one command at a time over every bank. The
register block holds the command parameters, starts a command, and records its completion.
The engine's ports on the register block are listed under Ports.

``MAINT_CMD`` (0x080, RW and W1P)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 10 10 68

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [1:0]
     - ``OP``
     - 0
     - ``gib_pkg::maint_op_e``: 0 clean, 1 invalidate, 2 clean-invalidate, 3 fetch and lock
       (address range only, :doc:`lockdown`). Ignored by the way kinds (a way shutdown
       always cleans and invalidates).
   * - [6:4]
     - ``KIND``
     - 0
     - 0 address range (``MAINT_FIRST`` to ``MAINT_LAST``), 1 set and way
       (``MAINT_SETWAY``), 2 whole cache, 3 way shutdown (way ``MAINT_SETWAY.WAY`` in
       every bank), 4 way power-up (same way); 5 to 7 reserved.
   * - [8]
     - ``INCL_LOCKED``
     - 0
     - The command also acts on locked lines, by the rules of :doc:`lockdown`
       (Maintenance). Stored like ``OP``; copied into the command at a start.
   * - [31]
     - ``START``
     - 0
     - W1P: start the command given by ``OP`` and ``KIND`` of this same write, with the
       parameter registers' values at that moment.

A write with ``START`` = 0 stores ``OP`` and ``KIND`` (any value) and starts nothing. A
write with ``START`` = 1 is refused with PSLVERR, and changes nothing, while
``MAINT_STATUS.BUSY`` = 1, when ``KIND`` >= 5, or when ``OP`` = 3 and ``KIND`` is not 0. Otherwise, in its execute
cycle *E*: ``OP`` and ``KIND`` are stored; the command (``OP``, ``KIND``, first and last
line, set, way, bank) is copied into the command registers that drive the engine, which
stay unchanged until the command completes, so the parameter registers may be rewritten
while a command runs; ``BUSY`` reads 1 and ``DONE``, ``ERROR`` and ``WROTE`` read 0 from
cycle *E* + 1; ``maint_cmd_valid`` is high from cycle *E* + 1 until the engine takes the
command (``maint_cmd_ready``).

``MAINT_STATUS`` (0x084, RO and W1C)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 10 10 68

   * - Bits
     - Field
     - Type, reset
     - Meaning
   * - [0]
     - ``BUSY``
     - RO, 0
     - A command has started and its completion has not arrived.
   * - [1]
     - ``DONE``
     - W1C, 0
     - The last command completed (set with the completion pulse, cleared by a start).
   * - [2]
     - ``ERROR``
     - W1C, 0
     - With ``DONE``: some bank met an uncorrectable word (``maint_done_error``).
   * - [3]
     - ``WROTE``
     - W1C, 0
     - With ``DONE``: at least one dirty line was written back (``maint_done_write``).
   * - [4]
     - ``LOCKED``
     - W1C, 0
     - With ``DONE``: a locked or window line was left unchanged, a fetched line is not
       locked, or a way shutdown was refused for lockdown (``maint_locked``,
       :doc:`lockdown`). Held in ``gib_regs_lock``; a start clears it.

The completion pulse ``maint_done`` in cycle *c* clears ``BUSY``, sets ``DONE``, loads
``ERROR`` and ``WROTE`` from ``maint_done_error`` and ``maint_done_write``, and sets
``IRQ_RAW.MAINT_DONE``, all from cycle *c* + 1. A completion pulse while ``BUSY`` is 0 is
ignored (and is an assertion failure). A clean or clean-invalidate completes only after the
write responses of its writebacks (:doc:`maint`, Engine timing); those of a way shutdown may
arrive after its completion. A memory write error is reported through the
``ERR_MEM_WRITE`` log and not through ``ERROR``.

Range registers ``MAINT_FIRST_LO`` to ``MAINT_LAST_HI`` (0x088 to 0x094, RW)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 12 10 58

   * - Register, bits
     - Field
     - Reset
     - Meaning
   * - ``MAINT_FIRST_LO`` [31:6]
     - ``ADDR``
     - 0
     - Physical address bits [31:6] of the first line of a range command.
   * - ``MAINT_FIRST_HI`` [7:0]
     - ``ADDR``
     - 0
     - Physical address bits [39:32] of the first line.
   * - ``MAINT_LAST_LO`` [31:6]
     - ``ADDR``
     - 0
     - Physical address bits [31:6] of the last line (inclusive).
   * - ``MAINT_LAST_HI`` [7:0]
     - ``ADDR``
     - 0
     - Physical address bits [39:32] of the last line.

Bits [5:0] of the ``_LO`` registers are reserved (a byte address written there keeps only
its line address). The command carries the 34-bit line addresses ``{HI[7:0], LO[31:6]}``.
A range whose last line is below its first is empty: the engine completes it with no
operation.

``MAINT_SETWAY`` (0x098, RW)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 10 10 68

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [9:0]
     - ``SET``
     - 0
     - Set within the bank (set/way command). Bits at or above ``SET_BITS`` are reserved.
   * - [19:16]
     - ``WAY``
     - 0
     - Way (set/way, way shutdown and way power-up commands). Bits at or above
       log2(``NUM_WAYS``) are reserved.
   * - [25:24]
     - ``BANK``
     - 0
     - Bank (set/way command). Bits at or above log2(``NUM_BANKS``) are reserved.

Because reserved bits read and store 0, every value software can store names a set, way
and bank that exist.

Way power and quiesce status
----------------------------

``WAY_POWER`` (0x0A0, RO register)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 62

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [15:0]
     - ``WAY_OFF``
     - input
     - ``maint_way_off``: bit *w* set when a shutdown of way *w* has completed in every
       bank, cleared when a power-up of *w* starts (from the maintenance engine).
   * - [31:16]
     - ``WAY_PWR``
     - input
     - ``way_power_en`` of bank 0 as driven by the power controller (the controller drives
       the same value to every bank): bit 16 + *w* is 1 while way *w* is powered.

Bits for ways at or above ``NUM_WAYS`` read 0. The value is sampled in the execute cycle.

``PWR_STATUS`` (0x0A4, RO register)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 62

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [2:0]
     - ``Q_STATE``
     - input
     - Q-channel device state from the power controller: 0 Q_RUN, 1 Q_REQUEST,
       2 Q_STOPPED, 3 Q_EXIT, 4 Q_DENIED, 5 Q_CONTINUE; 6 and 7 unused.
   * - [7:4]
     - ``RETAIN``
     - input
     - Bit 4 + *b*: bank *b*'s RAMs are in retention.
   * - [11:8]
     - ``INIT_BUSY``
     - input
     - Bit 8 + *b*: bank *b* runs a tag initialisation sweep.
   * - [15:12]
     - ``IDLE``
     - input
     - Bit 12 + *b*: bank *b* is idle.
   * - [19:16]
     - ``CLEAN``
     - input
     - Bit 16 + *b*: bank *b* holds no dirty line.

Bits for banks at or above ``NUM_BANKS`` read 0. These are level inputs from the banks'
``gib_pwr_bank_if`` and the power controller, sampled in the execute cycle.

Way power sequence (software)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

(:doc:`interfaces`, Decision (way power sequence).) To shut way *w* down: write
``MAINT_SETWAY.WAY`` = *w*, start ``KIND`` = 3, wait for ``DONE`` (``WAY_OFF`` bit *w*
is then 1), then clear ``WAY_ENABLE`` bit *w*; the way loses power
(``WAY_PWR`` bit *w* falls). To power it up: set ``WAY_ENABLE`` bit *w* (power returns at
once), then start ``KIND`` = 4 for *w* and wait for ``DONE``; the banks sweep the way's
tags before they allocate into it. Clearing ``WAY_ENABLE`` without a shutdown only stops
allocation into the way.

Interrupts
----------

Sources (the same bit in ``IRQ_RAW``, ``IRQ_STATUS`` and ``IRQ_ENABLE``):

.. list-table::
   :header-rows: 1
   :widths: 8 26 14 52

   * - Bit
     - Source
     - Enable reset
     - Set by
   * - 0
     - ``ERR_ECC_CORRECTED``
     - 0
     - an error event of kind 0
   * - 1
     - ``ERR_ECC_UNCORR``
     - 1
     - an error event of kind 1
   * - 2
     - ``ERR_ECC_UNCORR_VICT``
     - 1
     - an error event of kind 2
   * - 3
     - ``ERR_TAG_PARITY``
     - 1
     - an error event of kind 3
   * - 4
     - ``ERR_MEM_READ``
     - 0
     - an error event of kind 4
   * - 5
     - ``ERR_MEM_WRITE``
     - 1
     - an error event of kind 5
   * - 6
     - ``MAINT_DONE``
     - 0
     - a maintenance completion pulse
   * - 7
     - ``LOCK_ERR`` (``IRQ_LOCK_ERR_BIT``)
     - 1
     - an event that sets one of ``LOCK_STATUS`` bits [3:0] (:doc:`lockdown`)
   * - 8
     - ``BW_HOLD``
     - 0
     - a partition held back for ``BW_HOLD_THRESH`` consecutive cycles
       (``IRQ_BW_HOLD_BIT``, :doc:`bwreg`, Counters and hold-back interrupt)
   * - 9
     - ``WB_WAKE`` (``IRQ_WB_BIT``)
     - 0
     - a request that waited ``WB_WAKE_LIMIT`` cycles for the DRAM to leave self-refresh
       (:doc:`wbatch`, Registers)
   * - 10
     - ``SNOOP`` (``IRQ_SNOOP_BIT``)
     - 0
     - every snoop filter error event (:doc:`snoop`, Errors: CRRESP.Error, timeout, poisoned
       snoop data, directory parity), whether or not ``SNP_ERR_LOG`` already holds an
       earlier one

``IRQ_RAW`` (0x0C0, RO register)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bits [10:0], reset 0. Sticky: bit *i* is set by its source whatever ``IRQ_ENABLE`` holds,
and is cleared only by writing 1 to bit *i* of ``IRQ_STATUS``.

``IRQ_STATUS`` (0x0C4, W1C)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bits [10:0], reset 0. Reads ``IRQ_RAW`` AND ``IRQ_ENABLE``. Writing 1 to bit *i* clears
``IRQ_RAW`` bit *i* (whether or not it is enabled); a source event in the same ``clk``
cycle as the clear leaves the bit set.

``IRQ_ENABLE`` (0x0C8, RW)
~~~~~~~~~~~~~~~~~~~~~~~~~~

Bits [10:0], reset 0xAE (bits 1, 2, 3, 5 and 7). **Decision (snoop interrupt enable).** Bit
10 resets to 0: no snoop error can occur before software sets ``SNP_CTRL.EN`` for some port,
so the driver call that enables ports (``gib_l2c_snp_setup``) sets the enable in the same
step, and the reset value of the register stays the one of the design before the snoop
filter. ``irq`` is high while any bit of ``IRQ_RAW``
AND ``IRQ_ENABLE`` is 1 (a level, synchronous to ``pclk``, from a ``pclk`` flop; see
Latency). Clearing an enable bit lowers ``irq`` without clearing the raw bit.

Error logs and counters
-----------------------

There is one log and one counter per error kind *k* (``gib_pkg::err_kind_e``, 0 to 5).
Events arrive on ``gib_err_if`` from every bank and from the memory interface, one per
source and cycle, so up to ``NUM_BANKS`` + 1 events of one kind may arrive in one cycle.

**Log.** A log is empty (``VALID`` = 0, every field 0) after reset and after a clear.
An empty log takes the first event of its kind: ``VALID`` becomes 1 and bank, way, word,
syndrome and line address are held until software clears the log. When several events of
the kind arrive in the cycle that fills an empty log, it takes the one from the lowest
source (bank 0, bank 1, ..., then the memory interface) and sets ``OVERFLOW``. An event
of the kind that arrives while ``VALID`` is 1 sets ``OVERFLOW`` and changes nothing else.

**Counter.** ``ERR_COUNT(k)`` counts every event of kind *k* (all sources, several in a
cycle each counted), saturating at 0xFFFFFFFF; it is independent of the log.

**Clear** (``ERR_CLEAR``). No event is lost by a clear: after a clear executed in cycle
*E* the log holds the first event of its kind valid in cycle *E* - 1 or later (if any),
and the counter holds exactly the events of its kind valid in cycle *E* - 2 or later.

``ERR_CLEAR`` (0x0E0, W1P)
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Meaning
   * - [5:0]
     - ``CLR_LOG``
     - Bit *k*: empty the log of kind *k* (``VALID``, ``OVERFLOW`` and every field to 0).
   * - [13:8]
     - ``CLR_CNT``
     - Bit 8 + *k*: set ``ERR_COUNT(k)`` to zero.

Clearing a log does not clear ``IRQ_RAW``; software clears the interrupt through
``IRQ_STATUS``.

``ERR_INFO(k)`` (0x100 + 0x10 *k*, RO register)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 14 10 64

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [1:0]
     - ``BANK``
     - 0
     - ``err_event_t.bank``: bank of the line (memory errors: from the master ID).
   * - [7:4]
     - ``WAY``
     - 0
     - ``err_event_t.way`` (0 for memory errors).
   * - [10:8]
     - ``WORD``
     - 0
     - ``err_event_t.word``: 64-bit word of the line (ECC kinds; else 0).
   * - [23:16]
     - ``SYNDROME``
     - 0
     - ``err_event_t.syndrome`` (ECC kinds; else 0). ``ECC_POISON_MASK`` (0x03) marks a
       word poisoned earlier.
   * - [30]
     - ``OVERFLOW``
     - 0
     - More events of this kind arrived after (or with) the one logged.
   * - [31]
     - ``VALID``
     - 0
     - The log holds an event.

``ERR_ADDR_LO(k)`` (0x104 + 0x10 *k*) and ``ERR_ADDR_HI(k)`` (0x108 + 0x10 *k*), RO registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ERR_ADDR_LO(k)`` [31:6]: physical address bits [31:6] of the logged line
(``err_event_t.line_addr[25:0]``); bits [5:0] read 0. ``ERR_ADDR_HI(k)`` [7:0]: address
bits [39:32] (``line_addr[33:26]``). Both reset 0.

``ERR_COUNT(k)`` (0x10C + 0x10 *k*, RO register)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bits [31:0], reset 0: the saturating event count of kind *k*.

Performance counters
--------------------

Twelve free-running 48-bit counters, summed over every bank, count modulo 2^48 in
``clk`` (at 500 MHz a counter of one event a cycle per bank wraps after more than a day).
Software never reads the live counters: ``PERF_CTRL.SNAPSHOT`` copies all twelve in one
``clk`` edge into snapshot registers, and ``PERF_LO(i)`` and ``PERF_HI(i)`` read the
snapshot, so a set read after one snapshot is consistent across counters and across the
two halves of each.

.. list-table::
   :header-rows: 1
   :widths: 6 22 72

   * - *i*
     - Counter
     - Counts (per ``clk`` cycle, the number of sources with the event)
   * - 0
     - ``HITS``
     - ``bank_perf_t.hit`` of every bank: demand lookups that hit.
   * - 1
     - ``MISSES``
     - ``bank_perf_t.miss``: demand lookups that allocated or merged into an MSHR.
   * - 2
     - ``FILLS``
     - ``bank_perf_t.fill``: fills written.
   * - 3
     - ``WRITEBACKS``
     - ``bank_perf_t.writeback``: victim entries sent to memory.
   * - 4
     - ``FILL_LAT_SUM``
     - Sum of ``bank_perf_t.fill_latency`` over the fills counted by ``FILL_LAT_CNT``.
   * - 5
     - ``FILL_LAT_CNT``
     - Fills whose latency ``FILL_LAT_SUM`` holds (every ``bank_perf_t.fill``; equal to
       ``FILLS`` with the present bank events). Mean fill latency = ``FILL_LAT_SUM`` /
       ``FILL_LAT_CNT``, computed by software.
   * - 6
     - ``PF_ISSUED``
     - ``pf_issued``: prefetch requests taken by the request crossbar.
   * - 7
     - ``PF_USEFUL``
     - ``pf_useful``: prefetched lines used by a demand access.
   * - 8
     - ``PF_USELESS``
     - ``pf_useless``: prefetched lines evicted unused.
   * - 9
     - ``PF_DROP_BANK``
     - ``bank_perf_t.pf_dropped`` of every bank: prefetches dropped by a bank (hit, MSHR
       match, demand reserve).
   * - 10
     - ``PF_DROP_TRAIN``
     - ``pf_ev_drop``: prefetch events dropped at the trainer's input.
   * - 11
     - ``PF_BUF_OVF``
     - ``pf_buf_overflow``: candidates lost at the prefetch buffer (refused while full,
       or the oldest entry displaced by an MRU candidate).

``PERF_CTRL`` (0x200, W1P)
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Meaning
   * - [0]
     - ``SNAPSHOT``
     - Copy every live counter into its snapshot register. A snapshot executed in cycle
       *E* holds exactly the events valid in cycle *E* - 3 or earlier (since reset or the
       last clear).
   * - [1]
     - ``CLEAR``
     - Restart every live counter from zero: after a clear executed in cycle *E* a
       counter holds exactly the events valid in cycle *E* - 2 or later. The snapshot
       registers are not changed by a clear.

With both bits in one write, the snapshot takes the values before the clear and the
counters restart, so consecutive snapshot-and-clear writes count every event exactly
once. Snapshot registers reset to 0.

``PERF_LO(i)`` (0x210 + 8 *i*) and ``PERF_HI(i)`` (0x214 + 8 *i*), RO registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``PERF_LO(i)`` [31:0]: snapshot bits [31:0] of counter *i*. ``PERF_HI(i)`` [15:0]:
snapshot bits [47:32]; [31:16] read 0. Both reset 0.

Snoop filter (0x500 to 0x5FF)
-----------------------------

The registers of :doc:`snoop` (Registers), decoded by ``gib_regs_snoop`` inside
``gib_regs_file``. ``SNP_CTRL`` and ``SNP_TIMEOUT`` are live configuration
(``cfg_regs_t.snoop``: ``port_en`` and ``timeout``), seen by the ports and the banks from
cycle *E* + 1. The counters and the log take the banks' event words (``gib_snp_stat_if``,
one per bank, registered in the bank); an event word of cycle *c* is registered in the block
in *c* + 1, and is in the counters, the log and ``IRQ_RAW`` from *c* + 2 (one cycle earlier
than the error logs of the other kinds).

``SNP_CTRL`` (0x500, RW, live)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 14 10 64

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [3:0]
     - ``EN``
     - 0
     - Bit *p*: coherent port *p* takes part in coherence. Bits at or above
       ``CFG.coh_ports`` (main 4, smallest 1) are reserved (read 0, writes ignored). Change
       a bit only while no line is held by that port (after a whole-cache clean-invalidate).
       Ports at or above ``CFG.coh_ports`` send coherence kinds other than ``COH_NONE`` only
       while some bit is set (:doc:`snoop`, Coherent ports and the protocol subset).

``SNP_TIMEOUT`` (0x504, RW, live)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bits [15:0] ``CYCLES``, reset 0x1000: the limit in ``clk`` cycles from a snoop entry's
first flit to its last response; 0: no limit. Bits [31:16] reserved.

``SNP_SENT``, ``SNP_FILTERED``, ``SNP_BACKINV``, ``SNP_DIRTY`` (0x508 to 0x514, RO registers)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

32-bit counters, reset 0, wrapping, read live (no snapshot, no clear), each the sum over the
banks of the event bit of the same name: snoop flits sent (one per target port),
shareable requests whose lookup needed no snoop, back-invalidations begun (eviction and
maintenance), snoop responses that passed dirty data. Up to ``NUM_BANKS`` are added a cycle.

``SNP_ERR_COUNT`` (0x518, RO register)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

32-bit counter of snoop error events of every kind, reset 0, saturating at 0xFFFFFFFF
(a 33-bit sum, its carry selects the maximum). It is not cleared by ``SNP_ERR_LOG``.

``SNP_ERR_LOG`` (0x51C, RO fields, W1C)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 14 10 64

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [31]
     - ``VALID``
     - 0
     - A snoop error was logged since this bit was last cleared. Write 1 to clear. An error
       in the cycle of the clear is logged (the set wins), and ``VALID`` stays 1.
   * - [5:4]
     - ``KIND``
     - 0
     - ``gib_pkg::snp_err_e``: 0 CRRESP.Error, 1 timeout, 2 poisoned snoop data, 3
       directory entry with bad parity
   * - [2:0]
     - ``PORT``
     - 0
     - The port of the response (or of the missing response) that caused it

The log holds the first error after ``VALID`` was cleared: while ``VALID`` is 1 later errors
only count and set ``IRQ_RAW`` bit 10. When several banks report an error in the same cycle,
the lowest bank's is logged. ``KIND``, ``PORT`` and the address registers keep their values
when ``VALID`` is cleared.

``SNP_ERR_ADDR_LO`` (0x520) and ``SNP_ERR_ADDR_HI`` (0x524), RO registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The line of the logged error: ``_LO`` holds address bits [31:6] in bits [31:6] (bits [5:0]
read 0), ``_HI`` address bits [39:32] in bits [7:0].

Microarchitecture
-----------------

Structure
~~~~~~~~~

.. code-block:: text

   pclk domain                     |  clk domain
                                   |
   APB4 --> gib_regs_apb ----------+--> gib_handshake_sync (request word, 49 bits) -->
            (completer state,      |      gib_regs_file: access sequencer, decode,
             pready/prdata/pslverr)|      identity, configuration (live and staged),
        <-- answer register <------+--<-- gib_handshake_sync (answer, 33 bits)
                                   |      maintenance, power status, interrupt
   irq <-- gib_sync_2ff <----------+--<-- irq register (OR of raw AND enable)
                                   |      gib_regs_errlog: 6 logs, 6 counters
                                   |      gib_regs_perf: 12 counters, snapshot
                                   |      gib_regs_snoop: SNP_CTRL, SNP_TIMEOUT,
                                   |        snoop counters and error log
                                   |  --> gib_cfg_if, maintenance command
                                   |  <-- gib_err_if x (banks + 1), gib_perf_if x banks,
                                   |      gib_pwr_bank_if (mon), prefetch pulses, q_state,
                                   |      gib_snp_stat_if x banks

Modules (``rtl/regs/``, file list ``gib_regs.f``, read after ``rtl/pkg/gib_pkg.f``,
``rtl/if/gib_if.f`` and ``rtl/common/gib_common_b.f``): ``gib_regs_pkg`` (offsets, fields,
reset values, encodings; the same names as this chapter), ``gib_regs_apb`` (completer
and both handshake synchronizers),
``gib_regs_file`` (access sequencer, decode, read multiplexer and every register outside
the logs, counters and maintenance status), ``gib_regs_maint`` (maintenance command and
status, inside ``gib_regs_file``), ``gib_regs_snoop`` (the snoop filter registers, inside
``gib_regs_file``, beside ``gib_regs_vahint``, ``gib_regs_wbatch``, ``gib_regs_bwreg`` and
``gib_regs_lock``), ``gib_regs_errlog``, ``gib_regs_perf`` and the wrapper ``gib_regs``.

APB completer (``pclk``)
~~~~~~~~~~~~~~~~~~~~~~~~

States: idle, wait (request launched, answer not back), done. In idle, ``psel`` high
(setup or access phase) offers the request word to the request synchronizer; when it is
taken the completer waits. The answer synchronizer's word is taken as soon as it is valid
and registered into ``prdata`` and ``pslverr``; in the next cycle (state done)
``pready`` is high for one cycle, which ends the access phase, and the completer returns to
idle. ``pready``, ``prdata`` and ``pslverr`` are ``pclk`` flops. ``prdata`` and ``pslverr``
keep their value between accesses. A master that lowers ``psel`` before ``pready``
violates APB; the completer still finishes the crossing and answers the next access only
after it (the bound checker flags the violation).

Register file (``clk``)
~~~~~~~~~~~~~~~~~~~~~~~

The access sequencer takes the request word from the request synchronizer into an access
register (idle), executes it in the next cycle (execute cycle *E*: decode, error check,
read multiplexer into the answer register, write enables), and offers the answer to the
answer synchronizer in the cycle after (answer), returning to idle when it is taken. One
access is in the register file at a time; APB allows no more. The read multiplexer is split
by window (identity and configuration, maintenance and status, error logs, performance
snapshots), each an AND-OR of at most 32 registers.

Error events are registered once at the input (stage 1). From stage 1, per kind, the log
update (first source by fixed priority, overflow) and ``IRQ_RAW`` are computed, and the
number of events of the kind (0 to ``NUM_BANKS`` + 1) is registered (stage 2); the
saturating 32-bit counter adds it in stage 3 (a 32-bit add and its carry as saturation).

Performance events are registered at the input (stage 1); per counter the number of
events, or for ``FILL_LAT_SUM`` the 18-bit sum of the fills' latencies, is registered
(stage 2); the counter adds it in stage 3. A 48-bit add does not fit one 2 ns cycle, so
each counter is a low 24-bit part, a registered carry and a high 24-bit part: the carry
out of the low part in one cycle increments the high part in the next. The true value in
a cycle is ``(high + carry) x 2^24 + low``, and the high part's next value ``high +
carry`` is already computed for its own update, so the snapshot copies ``{high + carry,
low}`` in one edge.

The irq register is the OR of ``IRQ_RAW`` AND ``IRQ_ENABLE``, a ``clk`` flop; it crosses
into ``pclk`` through ``gib_sync_2ff`` (reset value 0), whose output flop drives ``irq``.

Clocks and resets
~~~~~~~~~~~~~~~~~

``gib_regs`` takes two resets, each already synchronised to its domain by a
``gib_reset_sync`` in the top level (asserted asynchronously, released synchronously):
``presetn`` for every ``pclk`` flop and ``rst_n`` for every ``clk`` flop, both used
synchronously. The only signals that cross the domains are the two handshake
synchronizers' request and acknowledge levels (each through a ``gib_sync_2ff`` inside
``gib_handshake_sync``; the data words are stable while their request is high) and the
irq level. As in :doc:`architecture` (Decision (reset of the two domains)), both resets
are asserted together at power-on; a reset of ``pclk`` alone is allowed only while no
access is in flight, and a reset of ``clk`` alone is not supported.

Ports
-----

``gib_regs #(CONFIG, CFG)``:

.. code-block:: text

   // APB4 completer and interrupt (pclk)
   input  logic        pclk
   input  logic        presetn          // pclk reset, already synchronised (gib_reset_sync)
   input  logic        psel, penable, pwrite
   input  logic [11:0] paddr
   input  logic [31:0] pwdata
   input  logic [3:0]  pstrb
   input  logic [2:0]  pprot            // ignored
   output logic        pready
   output logic [31:0] prdata
   output logic        pslverr
   output logic        irq              // level, from a pclk flop
   // Register file clock and reset
   input  logic        clk
   input  logic        rst_n            // clk reset, already synchronised (gib_reset_sync)
   // Configuration, error and performance events, power status
   gib_cfg_if.regblk        cfg
   gib_err_if.dst           bank_err [CFG.num_banks]
   gib_err_if.dst           mem_err
   gib_perf_if.dst          perf     [CFG.num_banks]
   gib_pwr_bank_if.mon      pwr_mon  [CFG.num_banks]   // idle, clean, init_busy, retain, power
   input  gib_regs_pkg::q_state_e q_state        // Q-channel state (3 bits, encoding above)
   // Prefetcher events of the cycle, each counted once: pulses for issued and buffer
   // overflow; counts over the banks (0 to CFG.num_banks, $clog2(CFG.num_banks+1) bits)
   // for useful, useless and events dropped by the trainer
   input  logic             pf_issued, pf_buf_overflow
   input  logic [$clog2(CFG.num_banks+1)-1:0] pf_useful, pf_useless, pf_ev_drop
   // Maintenance engine command (held from start until taken) and completion
   output logic                              maint_cmd_valid
   input  logic                              maint_cmd_ready
   output gib_pkg::maint_op_e                maint_cmd_op
   output gib_regs_pkg::maint_kind_e         maint_cmd_kind   // 3 bits, KIND encoding above
   output logic [gib_pkg::LINE_ADDR_W-1:0]   maint_cmd_first
   output logic [gib_pkg::LINE_ADDR_W-1:0]   maint_cmd_last
   output logic [gib_pkg::BANK_IDX_W-1:0]    maint_cmd_bank
   output logic [gib_pkg::SET_IDX_W-1:0]     maint_cmd_set
   output logic [gib_pkg::WAY_IDX_W-1:0]     maint_cmd_way
   input  logic                              maint_done       // pulse: command complete
   input  logic                              maint_done_error // with maint_done
   input  logic                              maint_done_write // with maint_done
   input  logic [gib_pkg::MAX_WAYS-1:0]      maint_way_off
   // Way lockdown (gib_regs_lock): include-locked flag of the command, locked completion
   output logic                              maint_incl // with the command
   input  logic                              maint_locked     // with maint_done
   // Snoop filter events of every bank (gib_regs_snoop)
   gib_snp_stat_if.dst      snp_stat [CFG.num_banks]

``gib_regs_file`` also takes ``bank_err`` (the same interface array as ``gib_regs_errlog``)
for the way lockdown error log. A discard release of a cache-as-RAM window starts its
invalidate through the same command registers as a software start (:doc:`lockdown`,
``CAR_CTRL(n)``), in a cycle with no APB access executing, so the two never meet.

The maintenance ports match the command ports of ``gib_maint`` (:doc:`interfaces`,
proposed boundary): ``cmd_valid``/``cmd_ready`` is a valid/ready pair, the command fields
are stable while ``maint_cmd_valid`` is high and stay stable until ``maint_done``; the
engine raises ``maint_done`` once per taken command, never before taking it. The
prefetcher's pulses are plain ports because the package has no interface for them; the
prefetcher needs one more pulse than its proposed boundary lists, ``pf_buf_overflow``.
The configuration interface, the error and performance interfaces and the power monitor
are the shared interfaces with the modports named.

Connections at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In ``gib_l2c_top`` the block replaces the APB tie-off and the constant configuration:
``presetn`` takes the ``pclk`` reset synchronizer's output and ``rst_n`` the ``clk``
one; ``bank_err``, ``mem_err``, ``perf`` and ``pwr_mon`` take the interface arrays that
the banks and the memory interface already drive. The maintenance engine drives
``maint_cmd_ready``, ``maint_done``, ``maint_done_error``, ``maint_done_write``,
``maint_locked`` and ``maint_way_off``, and takes ``maint_incl`` and the lock
mask (``cfg.regs.lock.ways``); the power and quiesce controller drives ``q_state`` (its Q-channel state
register, :doc:`power`); the prefetcher drives the five prefetch pulses; the banks drive
``snp_stat``. ``cfg.regs.snoop.port_en`` gives each coherent port *p* its ``coh_en`` (bit
*p*) and every other port the OR of the bits; the banks read ``cfg.regs.snoop.timeout``.

What is checked
---------------

Bound checkers in ``dv/assert/regs/`` (each file binds itself to its module):

- ``gib_regs_apb_chk`` (on ``gib_regs_apb``): APB4 protocol at the port. Requester side:
  a setup cycle is followed by an access cycle, an access cycle follows a setup cycle or a
  waiting access cycle, ``penable`` only with ``psel``, ``pwrite``, ``paddr``, ``pwdata``,
  ``pstrb`` and ``pprot`` stable from the setup cycle until ``pready``. Completer side:
  ``pready`` only in an access cycle and for one cycle, ``prdata`` zero with ``pslverr``,
  at most 16 wait states, no unknown control or answer.
- ``gib_regs_cdc_chk`` (on ``gib_regs_apb``): the crossing. Every request word launched in
  ``pclk`` is taken in ``clk`` exactly once, in order and unchanged; every answer offered in
  ``clk`` reaches ``pclk`` exactly once and unchanged; a request is launched only after the
  previous answer, and ``pready`` only once every launched access is answered.
- ``gib_regs_file_chk`` (on ``gib_regs_file``): one access in the register file at a time,
  the execute cycle followed by the answer, the answer held until taken, read data zero
  with an error.
- ``gib_regs_maint_chk`` (on ``gib_regs_maint``): the maintenance command held while valid
  and unchanged until its completion, valid only while busy, no start while busy, a
  completion only after the command was taken.

The common cells keep their own checkers (``gib_handshake_sync_chk``). Lint:
``lint/mk/regs.mk`` registers ``gib_regs`` as a lint and elaboration top in both
configurations, with the waivers of ``lint/regs.vlt``. Until a unit testbench written from
this chapter exists, the block has been run only in a smoke simulation outside the
repository (register write and read across the crossing in both configurations and at
several clock ratios, access errors, staged and live configuration, error logs with
overflow, interrupt set, mask and clear, counter snapshot and clear, maintenance start,
refusal and completion, back-to-back accesses).
