Memory interface
================

.. contents::
   :local:
   :depth: 2

This chapter is the microarchitecture of ``gib_mem_if`` (``rtl/mem/``), the unit between
the banks' MSHRs and victim buffers and the one AXI4 master toward DRAM. Its port list is
in :doc:`interfaces` (Unit module port lists); the ordering rules it enforces are in
:doc:`ordering` (Fills never wait; Victim buffer is probed until the write response;
Writes over reads past high water); its error events are in :doc:`errors`.

Structure
---------

.. code-block:: text

   miss_i[NB] ---> gib_mem_rd: RR over banks --> AR register ------------------------> AR
                   line table (RAM, per read ID)
   fill_o[NB] <--- fill register <-- assembly register <-- beat buffer (RAMs) <------- R

   between the sides:  to gib_mem_rd  read_hold (vb_high_water[NB], wr_pending), aw_free
                       to gib_mem_wr  ar_start, ar_free

   wb_i[NB] -----> gib_mem_wr: RR over banks --> AW register ------------------------> AW
                                             --> W register (one beat a cycle) ------> W
   wb_done_o[NB] <-- B register <-------------------------------------------------- B
                     ledger (RAM, per write ID)
   err_o <-------- gib_mem_err_q: read and write error queues, RR, drop count

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Function
   * - ``gib_mem_if``
     - Wrapper: interface arrays to flat arrays, the address-priority signals between the
       two sides, the error queue.
   * - ``gib_mem_rd``
     - Read side: miss requests to AR, R beats to whole-line fills, read error events.
   * - ``gib_mem_wr``
     - Write side: writebacks to AW and W, B to write done, write-response ledger, write
       error events.
   * - ``gib_mem_err_q``
     - Two event queues (reads, writes) of four events each and a round-robin arbiter
       toward ``err_o``; an event that finds its queue full is dropped and counted.

Master IDs
----------

IDs are allocated statically, one per MSHR and one per victim-buffer entry, so the memory
interface keeps no free list and never waits for an ID:

- ``ARID`` = ``mshr_id`` = ``BANK_INDEX * mshrs_per_bank + entry`` (main: 0 to 63;
  smallest: 0 to 7). A bank sends an MSHR's miss request again only after that MSHR's
  fill, so an ID is never in flight twice.
- ``AWID`` = ``vb_id`` = ``BANK_INDEX * victims_per_bank + entry`` (main: 0 to 31;
  smallest: 0 to 3). A victim entry is freed only by its write done, so a write ID is
  never in flight twice.
- A fill goes to bank ``RID >> log2(mshrs_per_bank)`` and a write done to bank
  ``BID >> log2(victims_per_bank)``. ID bits above the highest issued ID are not used.

Read side
---------

**Address.** A round-robin arbiter (``gib_rr_arbiter``) over the banks' miss requests
loads one request a cycle into the AR register while the register is empty or its AR is
taken (``m_arready``). ``miss_i.ready`` is the grant of a cycle that loads. The AR is
``{line_addr, 6'b0}``, one INCR burst of ``cfg_mem_beats`` beats of ``mem_data_w`` bits
(main: two beats of 256 bits; smallest: eight beats of 64 bits), ``m_arcache`` =
``4'b0011``, ``m_arprot`` = ``3'b000``. The same load writes the line address into the
line table (``gib_ram_1r1w``, one 34-bit word per read ID), which gives the address of a
failed fill for its error event.

**Data.** ``m_rready`` is high at all times: a beat is taken every cycle, from any ID in
any order (beats of one ID arrive in order, as AXI requires). Per read ID the unit keeps
a beat count and the worst response so far in flops (EXOKAY from memory counts as OKAY;
DECERR is worse than SLVERR). Every beat but the line's last is written into the beat
buffer: one ``gib_ram_1r1w`` per beat index *j* < ``cfg_mem_beats`` - 1, one word per
read ID (main: one RAM of 64 x 256 bits, 16,384 bits; smallest: seven RAMs of 8 x 64
bits, 3,584 bits). No RAM is searched: the ID addresses the word directly.

**Fill.** The line's last beat (``m_rlast``) reads the earlier beats of its ID back and
is held, with the ID and the worst response over the whole line, in the assembly register
(cycle *k* + 1). The fill register is loaded from the RAMs' read data and the assembly
register and drives ``fill_o[b].valid`` for the bank of the ID (cycle *k* + 2). Fills
have no ready: a bank takes a fill in the cycle it is valid (:doc:`ordering`, Fills never
wait). At most one fill leaves a cycle, since at most one last beat arrives a cycle.

**Hazard: beat buffer reuse.** A word of the beat buffer is written again only by a beat
of the same ID's next burst, and the bank sends that ID's next miss only after the fill
(cycle *k* + 2 at the earliest), so the read of cycle *k* never meets a write of the same
word. A last beat writes no RAM; beats of other IDs in the same cycles write other words.

**Read errors.** A fill whose worst response is SLVERR or DECERR carries it in
``fill_t.resp``; the bank does not install the line and answers every merged target with
the error (reads: on their beats; writes: SLVERR on B). In the assembly cycle the unit
also forms an ``ERR_MEM_READ`` event with the bank and the line address read from the
line table; way, word and syndrome are zero for memory errors.

Write side
----------

**Address and data.** A round-robin arbiter over the banks' writebacks picks one
writeback when no writeback is being sent. Starting it loads the AW register (``AWID`` =
``vb_id``, ``{line_addr, 6'b0}``, one INCR burst, same attributes as AR) and the W
register with beat 0 in the same cycle; the remaining beats follow one a cycle, straight
from the victim buffer's flit, which is held stable until taken. ``wb_i.ready`` is high
in the cycle the last beat is loaded, and the next writeback may start in the next cycle,
so W runs back to back. ``m_wstrb`` is all ones; ``m_wuser[w]`` is the poison bit of the
64-bit word in lanes ``[64w+63:64w]`` of the beat. AW is not issued ahead of its W beats
and a writeback's W beats are never interleaved with another's.

**Write-response ledger.** The same start writes the line address into the ledger
(``gib_ram_1r1w``, one word per write ID). ``m_bready`` is high at all times. A B in
cycle *k* raises ``wb_done_o[b].valid`` in cycle *k* + 1 with the ``vb_id`` and the
response, for the bank of the ID, which frees the victim entry then; until then the
entry is probed by every lookup (:doc:`ordering`, Victim buffer is probed until the
write response). A B with SLVERR or DECERR also forms an ``ERR_MEM_WRITE`` event with
the line address from the ledger; the data is lost and software is interrupted
(:doc:`errors`).

Address priority: one address a cycle, writes win past high water
------------------------------------------------------------------

The rule of :doc:`ordering` (Writes over reads past high water) is enforced with four
signals between the sides:

- ``ar_free`` (read side) and ``aw_free`` (write side): the AR, respectively AW, register
  is empty or its address is taken in this cycle, so it holds no address in the next
  cycle unless a new one is loaded. A new AR is loaded only with ``aw_free``, and a new
  writeback starts (AW loaded) only with ``ar_free``. ``m_arvalid`` and ``m_awvalid`` are
  therefore never high together, and the slave can never take an AR and an AW in one
  cycle, whatever its ready signals do.
- ``ar_start`` (read side): high in a cycle that loads a new AR. The write side starts no
  writeback in that cycle; it starts in the next cycle that loads no AR. So below high
  water a read wins when both want to start, and at most one new address appears a cycle.
- ``read_hold`` = (OR of the banks' ``vb_high_water``) AND ``wr_pending``, where
  ``wr_pending`` is high while a bank presents a writeback or one is being sent. While it
  is high no AR is loaded, so the AR register empties as soon as its address is taken and
  the waiting writeback starts in that cycle or the next: writes win.

``vb_high_water`` is the bank's registered comparison ``occupancy >=
CFG.victim_high_water``. A steady miss stream therefore cannot starve writebacks: at the
latest when a victim buffer reaches the mark, reads stop until its writebacks have been
sent. The hold ends as soon as no writeback waits, so the miss stream loses at most the
cycles of the writebacks that were waiting. An address already valid stays valid until
taken (AXI forbids withdrawing it); an AR waiting for ``m_arready`` delays a writeback,
and an AW waiting for ``m_awready`` delays the next AR, by the time the slave takes to
accept it. The AXI channels have no dependency between reads and writes, so this cannot
deadlock.

The address priority adds combinational paths from ``m_arready`` to ``wb_i.ready`` and
from ``m_awready`` to ``miss_i.ready``, beside the existing paths from ``m_awready`` and
``m_wready`` to ``wb_i.ready`` and from ``m_arready`` to ``miss_i.ready``; all of them end
in the banks' registers.

Error event queue
-----------------

A failed fill and a failed B may form their events in the same cycle. Each source has its
own ``gib_fifo`` of four events; a round-robin arbiter sends one event a cycle on
``err_o`` (valid only, one cycle after it forms at the earliest). An event that finds its
queue full is dropped and counted in a saturating 16-bit ``drop_count``; the register
block that reads the count and takes the events is not built yet, so at the top level the
events and the count have no destination (see :doc:`integration`).

Latency and throughput
----------------------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Path
     - Cycles
   * - miss request taken (cycle *k*) to ``m_arvalid``
     - *k* + 1
   * - last R beat of a line to ``fill_o.valid``
     - *k* + 2
   * - writeback granted to ``m_awvalid`` and W beat 0
     - *k* + 1
   * - ``m_bvalid`` to ``wb_done_o.valid`` and the write error event
     - *k* + 1
   * - error event formed to ``err_o.valid``
     - *k* + 1 at the earliest

One AR a cycle while misses wait and ``m_arready`` is high; one R beat a cycle from any
ID; one W beat a cycle. The fill path adds two cycles to the miss-bandwidth budget of
:doc:`architecture` (Miss bandwidth: AR register one cycle, fill assembly one cycle, fill
register to the bank). The unit test's streaming phase (every MSHR re-issued at once
against a memory with 150 cycles from AR handshake to first R beat) measures the R
channel: 26.4 bytes a cycle in the main configuration, against the target of at least
24; the smallest configuration has no target (eight MSHRs, 64-bit master: 3.2 bytes a
cycle).

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Array
     - Main
     - Smallest
   * - beat buffer (``gib_ram_1r1w``)
     - 1 x 64 x 256 = 16,384 bits
     - 7 x 8 x 64 = 3,584 bits
   * - line table (``gib_ram_1r1w``)
     - 64 x 34 = 2,176 bits
     - 8 x 34 = 272 bits
   * - ledger (``gib_ram_1r1w``)
     - 32 x 34 = 1,088 bits
     - 4 x 34 = 136 bits
   * - per read ID: beat count and worst response (flops)
     - 64 x (1 + 2)
     - 8 x (3 + 2)

With ``GIB_ASAP7`` defined the wrapper maps the main beat buffer onto 1R1W register-file
macros and keeps the other arrays, all of 4,096 bits or less, in flops.

Assertions and tests
--------------------

The bound checker ``gib_mem_if_chk`` (``dv/assert/mem/``) checks: AR, AW and W stable
while valid and not ready; ``m_rready`` and ``m_bready`` high; AR and AW bursts line
aligned, INCR, one line of full-width beats; W bursts of one line with ``m_wlast`` on the
last beat only and every strobe set; no read ID reused before its last R beat and R only for IDs in
flight, RLAST on a line's last beat; no write ID reused before its B and B only for IDs
in flight; read IDs within the MSHR range and write IDs within the victim range; at most
one fill and one write done a cycle, each to the bank of its ID; the banks' miss and
writeback requests stable until taken; ``m_arvalid`` and ``m_awvalid`` never high
together; at most one new master address a cycle; no new AR in the cycle after one with
a bank at high water and a writeback waiting; below high water, a waiting miss taken (and
its AR new in the next cycle) in every cycle in which neither address channel will hold
an address.

The unit test ``tb_gib_mem_if`` (``make test-one T=mem_if``, ``T=mem_if_client``) runs the
memory interface against an AXI memory model with random latency, interleaved and
out-of-order R beats, out-of-order B, SLVERR and DECERR on reads and writes, random
backpressure, and a phase with ``vb_high_water`` high; its scoreboard checks every fill
(data, response, bank), every write done, every error event, the address priority and
the streaming figure above.
