Integration
===========

.. contents::
   :local:
   :depth: 2

This chapter is for the SoC integrator: the top level ``gib_l2c_top`` (``rtl/top/``), its
flat ports, clocks and resets, how to select a configuration, the power and Q-channel
behaviour seen at the pins, the file lists, and how to run lint, tests, elaboration and
synthesis. The signal-by-signal table of the top is in
:doc:`interfaces` (Top-level flat port list); the clock domains and crossings are in
:doc:`architecture` (Clock and reset domains).

Configurations
--------------

``gib_l2c_top`` has one parameter, ``parameter string CONFIG = "datacenter_nvme"``; every
other size follows from ``gib_pkg::cfg_by_name(CONFIG)``. The two shipped names:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Quantity
     - ``"datacenter_nvme"`` (main, default)
     - ``"dramless_client"`` (smallest)
   * - capacity, ways, banks
     - 1 MiB, 16, 4
     - 32 KiB, 4, 2
   * - slave ports ``NP``, slave data width ``DW``
     - 6, 128
     - 2, 64
   * - master data width ``MW``
     - 256
     - 64
   * - outstanding line misses (master read IDs in use)
     - 64 (IDs 0 to 63)
     - 8 (IDs 0 to 7)
   * - outstanding writebacks (master write IDs in use)
     - 32 (IDs 0 to 31)
     - 4 (IDs 0 to 3)
   * - ports carrying a PC hash in ``AxUSER[11:0]``
     - 0 to 3
     - 0
   * - coherent (ACE) ports ``C`` = ``CFG.coh_ports``
     - 0 to 3 (4)
     - 0 (1)

Select a configuration by the parameter, in an instantiation
(``gib_l2c_top #(.CONFIG("dramless_client")) u_l2c (...)``) or on a tool's command line
(``-GCONFIG='"dramless_client"'`` for Verilator and slang, ``-G CONFIG="dramless_client"``
for Yosys ``read_slang``). An unknown name stops elaboration with an error
(``cfg_check``). Every width in the port list below that depends on the configuration is
written with ``NP``, ``DW`` and ``MW``.

Port list
---------

Ports are flat; per-slave-port signals are packed arrays indexed by port number, so port
*p*'s ``AWID`` is ``s_awid[p]``. Every port not marked ``pclk`` is synchronous to ``clk``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Group
     - Signals (direction, width)
   * - Clocks, resets, test
     - ``clk`` (in, 1), ``rst_n`` (in, 1), ``pclk`` (in, 1), ``presetn`` (in, 1),
       ``test_en`` (in, 1)
   * - AXI4 slave write address, per port
     - ``s_awvalid`` (in, NP), ``s_awready`` (out, NP), ``s_awid`` (in, NP x 8),
       ``s_awaddr`` (in, NP x 40), ``s_awlen`` (in, NP x 8), ``s_awsize`` (in, NP x 3),
       ``s_awburst`` (in, NP x 2), ``s_awlock`` (in, NP), ``s_awcache`` (in, NP x 4),
       ``s_awprot`` (in, NP x 3), ``s_awuser`` (in, NP x 16), ``s_awatop`` (in, NP x 6)
   * - AXI4 slave write data, per port
     - ``s_wvalid`` (in, NP), ``s_wready`` (out, NP), ``s_wdata`` (in, NP x DW),
       ``s_wstrb`` (in, NP x DW/8), ``s_wlast`` (in, NP)
   * - AXI4 slave write response, per port
     - ``s_bvalid`` (out, NP), ``s_bready`` (in, NP), ``s_bid`` (out, NP x 8),
       ``s_bresp`` (out, NP x 2)
   * - AXI4 slave read address, per port
     - ``s_arvalid`` (in, NP), ``s_arready`` (out, NP), ``s_arid`` (in, NP x 8),
       ``s_araddr`` (in, NP x 40), ``s_arlen`` (in, NP x 8), ``s_arsize`` (in, NP x 3),
       ``s_arburst`` (in, NP x 2), ``s_arlock`` (in, NP), ``s_arcache`` (in, NP x 4),
       ``s_arprot`` (in, NP x 3), ``s_aruser`` (in, NP x 16)
   * - AXI4 slave read data, per port
     - ``s_rvalid`` (out, NP), ``s_rready`` (in, NP), ``s_rid`` (out, NP x 8),
       ``s_rdata`` (out, NP x DW), ``s_rresp`` (out, NP x 4: ACE ``RRESP``, [1:0] the
       AXI response, [3:2] {IsShared, PassDirty}), ``s_rlast`` (out, NP)
   * - ACE extras of AR, AW and R, per port
     - ``s_arsnoop`` (in, NP x 4), ``s_ardomain`` (in, NP x 2), ``s_arbar`` (in, NP x 2),
       ``s_awsnoop`` (in, NP x 3), ``s_awdomain`` (in, NP x 2), ``s_awbar`` (in, NP x 2),
       ``s_rack`` (in, NP), ``s_wack`` (in, NP)
   * - ACE snoop address (AC), per port
     - ``s_acvalid`` (out, NP), ``s_acready`` (in, NP), ``s_acaddr`` (out, NP x 40),
       ``s_acsnoop`` (out, NP x 4), ``s_acprot`` (out, NP x 3)
   * - ACE snoop response (CR), per port
     - ``s_crvalid`` (in, NP), ``s_crready`` (out, NP), ``s_crresp`` (in, NP x 5)
   * - ACE snoop data (CD), per port
     - ``s_cdvalid`` (in, NP), ``s_cdready`` (out, NP), ``s_cddata`` (in, NP x DW),
       ``s_cdpoison`` (in, NP x DW/64), ``s_cdlast`` (in, NP)
   * - AXI4 master read address
     - ``m_arvalid`` (out), ``m_arready`` (in), ``m_arid`` (out, 6), ``m_araddr`` (out,
       40), ``m_arlen`` (out, 8), ``m_arsize`` (out, 3), ``m_arburst`` (out, 2),
       ``m_arcache`` (out, 4), ``m_arprot`` (out, 3)
   * - AXI4 master read data
     - ``m_rvalid`` (in), ``m_rready`` (out, always 1), ``m_rid`` (in, 6), ``m_rdata``
       (in, MW), ``m_rresp`` (in, 2), ``m_rlast`` (in)
   * - AXI4 master write address
     - ``m_awvalid`` (out), ``m_awready`` (in), ``m_awid`` (out, 6), ``m_awaddr`` (out,
       40), ``m_awlen`` (out, 8), ``m_awsize`` (out, 3), ``m_awburst`` (out, 2),
       ``m_awcache`` (out, 4), ``m_awprot`` (out, 3)
   * - AXI4 master write data
     - ``m_wvalid`` (out), ``m_wready`` (in), ``m_wdata`` (out, MW), ``m_wstrb`` (out,
       MW/8, always all ones), ``m_wlast`` (out), ``m_wuser`` (out, MW/64: poison bit per
       64-bit word)
   * - AXI4 master write response
     - ``m_bvalid`` (in), ``m_bready`` (out, always 1), ``m_bid`` (in, 6), ``m_bresp``
       (in, 2)
   * - APB4 register port (``pclk``)
     - ``psel``, ``penable``, ``pwrite`` (in, 1 each), ``paddr`` (in, 12), ``pwdata`` (in,
       32), ``pstrb`` (in, 4), ``pprot`` (in, 3), ``pready`` (out, 1), ``prdata`` (out,
       32), ``pslverr`` (out, 1)
   * - Interrupt (``pclk``)
     - ``irq`` (out, 1, level)
   * - Q-channel (device side)
     - ``qreqn`` (in, 1, asynchronous), ``qacceptn`` (out, 1), ``qdeny`` (out, 1),
       ``qactive`` (out, 1)
   * - Virtual-address hint channel
     - ``hint_valid`` (in, 1), ``hint_ready`` (out, 1), ``hint_op`` (in, 2),
       ``hint_port`` (in, 3), ``hint_vpage`` (in, 36), ``hint_ppage`` (in, 28)
   * - DRAM controller low-power handshake
     - ``mem_sr_allow`` (out, 1, register), ``mem_sr_active`` (in, 1)

**AXI slave ports.** ``AxUSER`` is ``[11:0]`` PC hash, ``[14:12]`` partition ID,
``[15]`` no-prefetch hint. Bursts are split at 64-byte line boundaries inside the cache;
any AXI4 burst type, size and length is accepted, exclusive access through ``AxLOCK`` and
AXI5 atomics through ``AWATOP``. ``s_arready``, ``s_awready`` and ``s_wready`` may depend
combinationally on the same channel's inputs (``AxID`` is looked up in the per-ID
ordering table in the cycle it is presented), as AXI permits; ``s_arready`` also depends
combinationally on the same port's ``s_awvalid``, ``s_awatop`` and ``s_awid`` (an AR is held
while an atomic of its ID, or an atomic with read data when the AR needs a new ordering-table
entry, is offered on AW).

**Coherent ports (ACE).** Ports 0 to ``C`` - 1 (main 0 to 3, smallest 0) are coherent:
besides their AXI4 channels they take the ACE signals of the rows above, in the subset of
:doc:`snoop` (Coherent ports and the protocol subset), for cores with write-back L1 data
caches. Ports ``C`` to ``NP`` - 1 are AXI4 only: their ACE inputs are ignored and their ACE
outputs are 0 (``s_acvalid``, ``s_crready``, ``s_cdready``, ``s_rresp[p][3:2]``); tie their
inputs to 0 and leave the outputs open. The meaning of the signals:

- ``s_arsnoop``, ``s_ardomain``, ``s_arbar``, ``s_awsnoop``, ``s_awdomain``, ``s_awbar``:
  ``ARSNOOP``, ``ARDOMAIN``, ``ARBAR``, ``AWSNOOP``, ``AWDOMAIN``, ``AWBAR`` of ACE, sampled
  with the address; barriers (``AxBAR`` not 0) and transactions outside the subset are
  answered SLVERR.
- ``s_rresp[p][3:2]``: {IsShared, PassDirty} of each R beat; PassDirty is always 0.
- ``s_rack``: one pulse per read, in the order of the reads' last R beats, at the earliest
  in the cycle after the ``RLAST`` handshake, as ACE requires. An AXI5 atomic (``AWATOP``
  with R data) needs no RACK: it is a write transaction, so the master sends none for its
  last R beat (one sent would acknowledge the next read). While the port's ``SNP_CTRL.EN``
  bit is set, the port counts every completed read (not an atomic) until its RACK (a queue of
  eight) and holds new R bursts back while that queue has no room, so a master that never
  pulses RACK stops its own reads and atomics; with the bit clear RACK is ignored.
  ``s_wack`` is taken and ignored (no write of the subset needs it).
- AC: one snoop at a time per port, ``s_acaddr`` the line address (bits [5:0] zero),
  ``s_acsnoop`` ReadClean (0010) or CleanInvalid (1001), ``s_acprot`` 0; ``s_acvalid`` and
  the payload are held until ``s_acready``.
- CR: ``s_crresp`` bits [0] DataTransfer, [1] Error, [2] PassDirty, [3] IsShared, [4]
  WasUnique; ``s_crready`` is high while the port waits for the response.
- CD: with DataTransfer, one whole line in ``64 / (DW/8)`` beats (main four, smallest
  eight) from offset 0, ``s_cdlast`` on the last, ``s_cdpoison`` one bit per 64-bit word
  (the word is stored poisoned, :doc:`errors`).

The master must answer every snoop on CR (and CD) without waiting for any transaction of
its own (ACE); a snoop that is not answered within ``SNP_TIMEOUT`` cycles is logged
(``SNP_ERR_LOG``, interrupt bit 10) and its trigger answered SLVERR, but the line stays
locked until the answer comes. After reset ``SNP_CTRL.EN`` is 0: no port takes part in
coherence, no snoop is sent, ``s_rresp[p][3:2]`` is 0 and every interface behaves as
without the snoop filter. Software enables the coherent ports with their L1s
(``gib_l2c_snp_setup`` in ``sw/``) before the L1s are turned on.

*Tie-off for a coherent port whose master has no L1* (an AXI4 master at an index below
``C``): ``s_arsnoop``, ``s_ardomain``, ``s_arbar``, ``s_awsnoop``, ``s_awdomain``,
``s_awbar`` all zero (ReadNoSnoop, WriteNoSnoop), ``s_rack = 1`` (every completed read
acknowledged at once, which is safe since such a master installs nothing; tying it to 0 is
safe only while the port's ``SNP_CTRL.EN`` bit stays clear), ``s_wack = 0``,
``s_acready = 1``, ``s_crvalid = 0``, ``s_crresp = 0``, ``s_cdvalid = 0``, ``s_cddata``,
``s_cdpoison`` and ``s_cdlast`` zero; leave ``s_acvalid``, ``s_acaddr``, ``s_acsnoop``,
``s_acprot``, ``s_crready``, ``s_cdready`` and ``s_rresp[p][3:2]`` open. Such a port is
never snooped: a port is snooped only for lines it read with a tracking read (ReadShared,
ReadClean, ReadNotSharedDirty, ReadUnique, CleanUnique, MakeUnique, which need a shareable
``ARDOMAIN`` and a non-zero ``ARSNOOP``), and with these ties its reads are never tracking.
Should a snoop reach it anyway, ``s_acready = 1`` takes it and the missing response is
logged as a timeout rather than blocking AC. Its requests are then non-snooping
(``COH_NONE``) whatever ``SNP_CTRL.EN`` holds: they neither snoop the L1s nor are seen by
them, so keep its ``SNP_CTRL.EN`` bit clear and share no cacheable data between it and the
cores with L1s without cache maintenance in software. A master without an L1 that must see
the L1s' data coherently (I/O coherence) instead drives ``s_ardomain = 2'b01`` with
``s_arsnoop = 0`` (ReadOnce) and ``s_awdomain = 2'b01`` with ``s_awsnoop = 0``
(WriteUnique), with its ``SNP_CTRL.EN`` bit set and the other ties above; ACE then limits
each of its transactions to one line (one that crosses a line is answered SLVERR), or
attach it to a port at or above ``C``, whose requests are I/O coherent while any port is
enabled.

**AXI master port.** Every transaction is one line: a line-aligned INCR burst of
``64 / (MW/8)`` beats of the full width (main two beats, smallest eight). Up to 64 (main)
reads are in flight and their R beats may return in any order and interleave across IDs;
``m_rready`` and ``m_bready`` are high at all times. ``m_arvalid``, ``m_awvalid`` and
``m_wvalid`` are driven from registers and depend on no ready of the same cycle.
The AR channel and the AW/W channels are independent: ``m_arvalid`` and ``m_awvalid`` may
be high in the same cycle, an AR that the memory holds off delays no writeback and an AW
held off delays no read; while a victim buffer is at its high-water mark and a writeback
waits, no new AR is issued (:doc:`mem`, Address channels and the high-water rule). The poison bits in ``m_wuser`` mark words that were
uncorrectable in the cache; a memory that has no poison storage may ignore them, but then
the error is not seen on a later read.
Responses other than OKAY on R make the line not installed and reach the requesters; on
B they are logged (see :doc:`errors`).

**Virtual-address hint channel.** One valid/ready channel in ``clk`` for every core or
its MMU (:doc:`vahint`, Hint channel): ``hint_op`` 0 inserts the translation
``{hint_port, hint_vpage} -> hint_ppage`` (virtual page ``vaddr[47:12]``, physical page
``addr[39:12]``), 1 invalidates ``{hint_port, hint_vpage}``, 2 invalidates every
translation of ``hint_port``; 3 is reserved (taken, no effect). ``hint_port`` is the slave
port whose accesses the translation describes. Timing: the source holds ``hint_valid`` and
the payload until the cycle with ``hint_ready`` high; ``hint_ready`` is a register, low in
reset and the cycle after, then high in every cycle (one operation a cycle) and independent
of ``hint_valid``; the inputs are sampled at the ``clk`` edge (input delay as the other
``clk`` ports). An operation taken in cycle *c* is used by lookups from cycle *c* + 2.
Hints are not ordered against AXI traffic and change performance only: a missing, late or
stale hint costs prefetches, never data. A source that remaps a physical page sends the
invalidation of the old virtual page first; whatever it does, every translated prefetch
target is checked against the DRAM address windows (``VAH_WIN<w>_*``), which software
programs to the SoC's DRAM before it sets ``VAH_CTRL.ENABLE`` (off after reset). The hint
table runs on the ungated ``clk``: hints are taken while the prefetcher's clock is gated and
do not wake it, and ``hint_valid`` does not hold off quiescence (an operation waiting on a
stopped clock is taken when the clock returns).

**DRAM self-refresh handshake.** Two ``clk`` signals toward the DRAM controller
(:doc:`wbatch`, Self-refresh handshake): ``mem_sr_allow`` (a register) is high while the
cache has nothing outstanding on the master and promises to present nothing until it has
lowered it; ``mem_sr_active`` is high while the controller is in self-refresh (or entering
or leaving it). The controller may raise ``mem_sr_active`` only after a cycle with
``mem_sr_allow`` high, and lowers it once it can take requests again after
``mem_sr_allow`` fell (its exit latency); the cache presents no AR, AW or W while it is
high. Both are off after reset (``WB_CTRL`` = 0: ``mem_sr_allow`` stays low). The input
``mem_sr_active`` has a register path into the memory interface's issue condition; give it
the input delay of the other ``clk`` ports.

*Tie-off for a controller without self-refresh:* ``mem_sr_active = 1'b0``,
``mem_sr_allow`` left open. The cache then behaves as without the feature whatever
``WB_CTRL`` holds, except that batching (``WB_CTRL.BATCH_EN``) still holds dirty
evictions while the master is idle.

*Tie-off for an SoC without an MMU hint source:* ``hint_valid = 1'b0``, ``hint_op``,
``hint_port``, ``hint_vpage`` and ``hint_ppage`` all zero, ``hint_ready`` left open. The
prefetcher is then the page-limited prefetcher of :doc:`prefetch`, with or without
``VAH_CTRL.ENABLE``.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1
   :widths: 16 20 64

   * - Signal
     - Frequency
     - Use
   * - ``clk``
     - 500 MHz
     - Everything but the APB slave and ``irq``: slave and master AXI ports, Q-channel.
   * - ``pclk``
     - 100 MHz
     - APB4 and ``irq``. Asynchronous to ``clk``.
   * - ``rst_n``
     - reset of ``clk``
     - Active low, asserted asynchronously, released synchronously inside the IP
       (``gib_reset_sync``, two ``clk`` edges).
   * - ``presetn``
     - reset of ``pclk``
     - As ``rst_n``, in the ``pclk`` domain.
   * - ``test_en``
     - static
     - Forces every clock gate open for scan (the scan input of each bank's and the
       prefetcher's ``gib_clock_gate``).

``rst_n`` and ``presetn`` are asserted together at power-on (:doc:`architecture`, Clock
and reset domains). After the release of ``rst_n`` every bank sweeps its tags to invalid,
one set a cycle (``sets_per_bank`` cycles: main 256, smallest 64); the slave ports hold
``s_arready`` and ``s_awready`` low until every sweep has finished and the Q-channel has
left reset (below). Every crossing between the two clocks goes through the synchronizer
cells in ``rtl/common``; the timing constraints group the clocks as asynchronous and
time no path between them.

Power and Q-channel
-------------------

Every unit is in the top: the prefetcher (``gib_prefetch``), the maintenance engine
(``gib_maint_engine``), the power and quiesce controller (``gib_pwr_ctrl``) and the
register block (``gib_regs``); no output is tied to a fixed value. The controller
(:doc:`power`) gates the clock of each bank and of the prefetcher (``clk`` through one
``gib_clock_gate`` each, the same edges; paths between gated and ungated units are
ordinary synchronous paths), puts the banks' RAMs in retention on quiesce and, when
enabled, on long idle, powers the ways that maintenance has not shut down, and drives the
device side of the Q-channel (AMBA Low Power Interface Specification, Q-channel):

.. list-table:: Q-channel at the pins
   :header-rows: 1
   :widths: 16 84

   * - Output
     - Behaviour
   * - ``qacceptn``
     - Register, low in reset. Out of reset the device is in Q_STOPPED; with ``qreqn``
       high it moves to Q_EXIT and raises ``qacceptn`` (Q_RUN) once every bank has
       finished its reset tag sweep (``sets_per_bank`` cycles: main 256, smallest 64). If
       ``qreqn`` is low when reset is released the device stays in Q_STOPPED, with the slave
       ports held, until ``qreqn`` rises. In Q_RUN, ``qreqn`` low makes the cache hold its
       slave ports (``s_arready``, ``s_awready`` low), drain every accepted transaction,
       optionally clean every dirty line (``Q_POLICY.CLEAN_FIRST``), close every clock gate
       and put the RAMs in retention; ``qacceptn`` then falls (Q_STOPPED), 8 to 9 ``clk``
       cycles after ``qreqn`` on an idle cache with no clean (requirement: 64). ``qreqn``
       high again ends retention and, after the wake time ``RET_CTRL.RET_WAKE_CYCLES``,
       raises ``qacceptn`` (Q_RUN).
   * - ``qdeny``
     - Register, low in reset. Rises with ``Q_POLICY.DENY_PENDING`` set, when an AR or
       AW waits at a slave port while the cache drains for a quiescence request
       (Q_DENIED; the cache runs normally), and with ``Q_POLICY.CLEAN_FIRST`` set while a
       cache-as-RAM window is active (:doc:`lockdown`, Q-channel: its lines can be neither
       written back nor dropped); it falls after ``qreqn`` rises again
       (Q_CONTINUE, then Q_RUN). With the reset value 0 no request is denied: an AR or AW
       that arrives during the drain waits, held, until after the exit.
   * - ``qactive``
     - High while any slave port has an AR or AW waiting (unregistered, from ``s_arvalid``
       and ``s_awvalid``, so it rises while ``clk`` is stopped) or has work in flight, or
       any bank, the prefetcher or the maintenance engine is busy (registered); high from
       reset through the tag sweep.

In Q_STOPPED the SoC may stop ``clk``; it must keep the RAM supply (retention) unless
``Q_POLICY.CLEAN_FIRST`` was set, since dirty lines are kept in the retained arrays
otherwise. ``qreqn`` is asynchronous and synchronised inside (two ``clk`` stages); the
path from ``s_arvalid`` and ``s_awvalid`` to ``qactive`` is an input-to-output path to be
constrained by the integrator. Reset values of the power controls (:doc:`registers`):
clock gating on (``CG_CTRL.CG_ENABLE`` = 1, a gate closes after 8 idle cycles), long-idle
retention off (``RET_CTRL.RET_ENABLE`` = 0), no clean and no deny on quiesce
(``Q_POLICY`` = 0). The register block's ``PWR_STATUS.Q_STATE`` shows the device state.

Boot firmware without DRAM (cache-as-RAM)
-----------------------------------------

Way lockdown and cache-as-RAM (:doc:`lockdown`) need no pin: they are programmed through
APB (0x300 to 0x350). Before the DRAM controller is up, firmware locks ways, enables up to
two windows and runs its stack and data there: the master port issues no read and no write
for window addresses (zero-fill), provided the prefetcher is off and nothing else outside
the windows is accessed; ``sw/gib_l2c_lock.c`` holds the sequence
(``gib_l2c_car_boot_begin``, ``gib_l2c_car_boot_end``). A window of the size of one way of
the cache (main 64 KiB, smallest 8 KiB) per locked way fits every set once. Keep the RAM
supply while a window holds data: its lines exist nowhere else.

File lists and defines
----------------------

Read the file lists in this order (each ``.f`` holds one path per line, relative to the
repository root, in dependency order):

.. code-block:: text

   rtl/pkg/gib_pkg.f          shared package
   rtl/if/gib_if.f            unit interfaces
   rtl/common/gib_common_a.f  flow-control cells (FIFO, slices, arbiters, credits, muxes)
   rtl/common/gib_common_b.f  RAM wrappers, clock gate, synchronizers, SECDED
   rtl/port/gib_port.f        slave port
   rtl/xbar/gib_xbar.f        request, response and snoop crossbars
   rtl/bank/gib_bank.f        bank (tag pipeline, data array, MSHRs, victim buffer, atomics)
   rtl/mem/gib_mem.f          memory interface
   rtl/prefetch/gib_prefetch.f  prefetcher
   rtl/regs/gib_regs.f        register block
   rtl/pwr/gib_pwr.f          power and quiesce controller
   rtl/maint/gib_maint.f      maintenance engine
   rtl/top/gib_top.f          gib_l2c_top

Without defines the RAM wrappers and the clock gate are behavioural simulation models.
With ``GIB_ASAP7`` defined they map onto the ASAP7 platform's cells and RAM macros (arrays
above 511 bits onto the one-port ``fakeram7_*`` and 1R1W ``fakeregfile_*`` macros,
smaller ones onto flops); the macros' Verilog views are black boxes of the platform. The
bound checkers under ``dv/assert/`` are for simulation only.

Running the checks
------------------

Every target is run from the repository root and writes under ``build/``; each prints one
line per check and a summary, and fails if any check failed or could not run.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Command
     - What it does
   * - ``make lint``
     - Verilator ``--lint-only -Wall`` and slang on every lint top (``gib_l2c_top`` and
       each unit) in both configurations, with the waivers in ``lint/*.vlt`` (each with its
       reason); Verible's format check and a 100-column check on every SystemVerilog file.
   * - ``make test``
     - Builds (Verilator) and runs every registered unit and top-level test; known-failing
       tests (``dv/tests/known_failing.txt``) run and are reported apart.
   * - ``make test-one T=name``
     - One test, e.g. ``T=top_smoke`` or ``T=mem_if_client``; log in
       ``build/test/<name>/run.log``.
   * - ``make elab``
     - Yosys ``read_slang`` of ``gib_l2c_top`` in both configurations: no undriven bit, no
       latch outside the clock gate, no combinational loop, no multiply driven net. The
       main configuration takes about 7 minutes and 8 GB of memory.
   * - ``make synth [CONFIG=name]``
     - OpenROAD flow synthesis on ASAP7 (default the main configuration), then static
       timing at the slow and fast corners and a summary (cells, flops, area and RAM
       macros per unit and per part of each bank, the RAM macros by instance; worst setup
       and hold slack and the ten worst paths per corner, and the worst setup path of each
       unit and bank part with its start and end). The units and the bank's parts are kept
       as blocks and mapped in parallel jobs of whole modules (``GIB_ABC_JOBS``, default
       ``NUM_CORES``).
   * - ``make synth-unit UNIT=u``, ``make pnr-unit UNIT=u``
     - One unit on its own (smallest configuration unless ``CONFIG`` is given): synthesis
       and timing, or the whole layout flow with timing of the routed result. ``u`` is a
       unit (``bank``, ``port``, ``req_xbar``, ``rsp_xbar``, ``snp_xbar``, ``mem_if``,
       ``prefetch``, ``regs``, ``maint_engine``, ``pwr_ctrl``; ``snp_xbar`` has not been run
       through the flow yet) or a part of the bank (``tag_pipe``, ``data_array``,
       ``bank_post``, ``mshr_file``, ``victim_buffer``, ``bank_rsp``, ``atomic_unit``).
       The summary fails on a register without a clock, an endpoint without a constraint or
       a port without a delay.
   * - ``make pnr``
     - The smallest configuration through the whole layout flow, with timing at both
       corners of the routed result.

``VERILATOR_JOBS=N`` sets the compile parallelism of test builds (default 2). Verilator,
slang, Verible, Yosys with ``read_slang`` and, for synthesis and layout, the OpenROAD flow
scripts (``FLOW_HOME``) with the ASAP7 platform must be on the path.

Timing constraints
------------------

``syn/gib_l2c.sdc`` defines ``clk`` (2,000 ps) and ``pclk`` (10,000 ps), from unrelated
sources, and puts on every port a maximum input and output delay of 30 % of the period,
relative to the clock of its interface (``pclk``: the APB signals and ``irq``; ``clk``:
all others). The integrator's own constraints should keep at least the remaining 70 % of
a period for the logic inside the block on every port. ``qreqn`` is asynchronous and
synchronised inside; the constraint on it only bounds its wire delay.

Minimum delays: every input has a minimum input delay of 30 ps (the fast-corner
clock-to-Q of the smallest ASAP7 flop) and every output a minimum output delay of -50 ps
(the block holds each output for 50 ps after the clock edge). The integrator's
environment should change no input earlier than 30 ps after the edge at ``clk`` (or
``pclk``), and may rely on outputs holding for 50 ps. The same budget is applied to every
unit laid out on its own, so that a path from one unit's flop to another's is checked for
hold in two halves that compose, with 20 ps for the skew between the units' registers'
clocks (a bank's clock passes through its clock gate). A unit's port delays count from the
clock at its registers (the clock pin of one of them), since the block's clock tree clocks
every unit's registers at the same time; the top's count from its clock ports.

The ``clk``/``pclk`` crossings are not an asynchronous clock group: the first flop of each
two-flop synchronizer has no setup or hold check (its input changes at any phase), and the
two data words of the APB crossing (the request word into ``clk``, the answer word into
``pclk``) are bounded to one period of the destination clock of data path, since the
destination copies the word two destination edges after its synchronized request and the
copy is coherent only if the word has settled. Every other path between the two clocks
would be timed as a synchronous path; there is none.

Units laid out on their own take the same file: the prefetcher's ``clk_hint`` (its hint
table; ``clk`` at the top) is a second clock with ``clk``'s period and edges, timed
synchronously with the prefetcher's ``clk``; the power controller's gated clock outputs
``bank_gclk`` and ``pf_gclk`` are generated clocks of ``clk`` with no output delay.
