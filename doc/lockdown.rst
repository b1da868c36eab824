Way lockdown and cache-as-RAM
=============================

.. contents::
   :local:
   :depth: 2

This chapter specifies way lockdown, lockdown fill and cache-as-RAM: the registers
(offsets 0x300 to 0x37F), the window check in the tag pipeline, the allocation rules, the
zero-fill path, writeback suppression, window release, the interaction with maintenance,
way shutdown and the Q-channel, the errors, and the boot flow that software runs. It
extends :doc:`bank`, :doc:`maint`, :doc:`power` and :doc:`registers`; where those chapters
say "every way" or "every line", the rules below restrict them. The RTL and the tests of
this feature are written against this chapter.

Terms
-----

- **Lock mask** ``L``: the value of ``LOCK_WAYS.WAYS``, one bit per way, the same in every
  bank. A *locked way* is a way *w* with ``L[w]`` = 1; a *locked line* is a valid line in a
  locked way. Lines that were in a way when it was locked stay and are locked lines.
- **Window**: cache-as-RAM window *n* (*n* = 0, 1; ``gib_pkg::LOCK_WINDOWS`` = 2 in every
  configuration), given by a base, a size and an enable (``CAR_BASE_LO(n)``,
  ``CAR_BASE_HI(n)``, ``CAR_SIZE(n)``, ``CAR_CTRL(n).EN``). The size is a power of two
  from 4 KiB (``LOG2`` = 12) to 2^39 bytes (``LOG2`` = 39); the window holds the byte
  addresses *a* with *a*\ [39:``LOG2``] = base[39:``LOG2``]; base bits below ``LOG2`` are
  ignored. A window is *active* while its ``EN`` is 1. An address *in a window* means in
  an active window.
- **Window line**: a valid line in a locked way whose address is in an active window. A
  line with a window address in an unlocked way is an ordinary line (software prevents
  this, see Boot flow).
- **Fill window**: the address window of lockdown fill (``LOCK_FILL_BASE_LO``,
  ``LOCK_FILL_BASE_HI``, ``LOCK_FILL_SIZE``), with the same base and size rule.
- **On ways** ``ON``: ways powered and live in the bank and not being shut down
  (``way_live`` AND NOT ``shut_pend``, :doc:`bank`, Victim select).
- **Reserved ways** ``R``: ways of the set reserved by a pending fill or by the atomics unit
  (:doc:`bank`, Victim select).

Function
--------

1. **Lockdown by way.** Ordinary allocation never chooses a locked way as victim: the lock
   mask is removed from every partition's allocation mask and from the fallback set.
   Lookups, hits, writes, atomics and exclusives are unchanged in locked ways.
2. **Lockdown fill.** While ``LOCK_FILL.EN`` = 1, a demand miss that allocates (read with
   allocation, write, full-line write, atomic fetch) whose request partition equals
   ``LOCK_FILL.PART`` (when ``PART_EN`` = 1) or whose address is in the fill window (when
   ``WIN_EN`` = 1) allocates into the locked ways only. A maintenance *fetch and lock by
   range* command (``MAINT_CMD.OP`` = 3) loads every line of a range into the locked ways,
   whatever ``LOCK_FILL`` holds.
3. **Cache-as-RAM.** An access in a window that misses allocates into a free locked way
   with no memory read: the line is installed valid and dirty with every byte zero (the
   bytes of a write merged in), ECC-encoded like any line. A window line is never written
   back while its window is active: no eviction, no clean, no quiesce clean writes it.
4. **Release.** ``CAR_CTRL(n)`` releases window *n* either *keeping* its lines (they
   become ordinary dirty lines in their locked ways, written back when cleaned or, once
   their way is unlocked, when evicted) or *discarding* them (invalidated, nothing
   written back).

Registers
---------

All registers of the feature are in ``rtl/regs/gib_regs_lock.sv`` (decode of 0x300 to
0x37F). Access rules, PSLVERR and timing are those of :doc:`registers`: an unmapped
offset in the range answers PSLVERR; every register below is 32 bits; reserved bits read
0 and ignore writes. All configuration fields are **live**: a write executed in cycle *E*
is seen by every bank from cycle *E* + 1 (no ``CFG_APPLY``). An AXI access issued after
the APB write has completed (``pready``) therefore sees the new value.

.. list-table:: Register map of the feature
   :header-rows: 1
   :widths: 16 22 12 50

   * - Offset
     - Name
     - Type
     - Function
   * - 0x300
     - ``LOCK_WAYS``
     - RW
     - Lock mask
   * - 0x304
     - ``LOCK_FILL``
     - RW
     - Lockdown fill mode: enable, partition match, window match
   * - 0x308
     - ``LOCK_FILL_BASE_LO``
     - RW
     - Fill window base, address bits [31:12]
   * - 0x30C
     - ``LOCK_FILL_BASE_HI``
     - RW
     - Fill window base, address bits [39:32]
   * - 0x310
     - ``LOCK_FILL_SIZE``
     - RW
     - Fill window size, log2 of bytes
   * - 0x320 + 0x10 *n*
     - ``CAR_BASE_LO(n)``
     - RW
     - Window *n* base, address bits [31:12]
   * - 0x324 + 0x10 *n*
     - ``CAR_BASE_HI(n)``
     - RW
     - Window *n* base, address bits [39:32]
   * - 0x328 + 0x10 *n*
     - ``CAR_SIZE(n)``
     - RW
     - Window *n* size, log2 of bytes
   * - 0x32C + 0x10 *n*
     - ``CAR_CTRL(n)``
     - RW, W1P, RO
     - Window *n* enable, release, release busy
   * - 0x340
     - ``LOCK_STATUS``
     - W1C, RO
     - Sticky error and refusal flags; window activity
   * - 0x344
     - ``LOCK_ERR_INFO``
     - RO, W1C
     - Log of the first window allocation error: valid, overflow, bank
   * - 0x348
     - ``LOCK_ERR_ADDR_LO``
     - RO
     - Logged line address, bits [31:6]
   * - 0x34C
     - ``LOCK_ERR_ADDR_HI``
     - RO
     - Logged line address, bits [39:32]
   * - 0x350
     - ``LOCK_ERR_COUNT``
     - RO
     - Window allocation errors (32 bits, saturating)

*n* = 0 or 1. The offsets 0x314 to 0x31C, 0x354 to 0x37F are unmapped (PSLVERR).

``LOCK_WAYS`` (0x300, RW)
~~~~~~~~~~~~~~~~~~~~~~~~~

Bits [15:0] ``WAYS``, reset 0: bit *w* locks way *w* in every bank. Bits at and above
``NUM_WAYS`` are reserved (read 0). A write is **refused** (the register keeps its value,
``LOCK_STATUS.WAYS_REFUSED`` is set, the access ends without PSLVERR) when:

- the new mask would leave no way that is unlocked and not shut down, that is when
  (new ``WAYS`` OR ``WAY_POWER.WAY_OFF``) covers every way of the configuration; or
- a window is active or a discard release is running (any ``CAR_CTRL(n).EN`` or
  ``CAR_CTRL(n).BUSY``) and the new mask clears a bit that is set (while a window is
  active, ways may be added to the lock mask, never removed, so a window line never
  becomes an evictable ordinary line).

``LOCK_FILL`` (0x304, RW)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 12 10 66

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [0]
     - ``EN``
     - 0
     - Lockdown fill mode on.
   * - [1]
     - ``PART_EN``
     - 0
     - Misses of partition ``PART`` are lockdown fills.
   * - [2]
     - ``WIN_EN``
     - 0
     - Misses with an address in the fill window are lockdown fills.
   * - [6:4]
     - ``PART``
     - 0
     - Partition (folded into the configured range by bit slice, as AxUSER is).

``LOCK_FILL_BASE_LO`` / ``_HI``, ``CAR_BASE_LO(n)`` / ``_HI(n)`` (RW)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``_LO``: bits [31:12] hold address bits [31:12] of the base, reset 0 (bits [11:0] read 0).
``_HI``: bits [7:0] hold address bits [39:32], reset 0.

``LOCK_FILL_SIZE``, ``CAR_SIZE(n)`` (RW)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bits [5:0] ``LOG2``, reset 12: the window is 2^\ ``LOG2`` bytes. A write of a value below
12 stores 12, above 39 stores 39 (a read returns the stored value).

``CAR_CTRL(n)`` (0x32C + 0x10 *n*)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 12 12 64

   * - Bits
     - Field
     - Type, reset
     - Meaning
   * - [0]
     - ``EN``
     - RW, 0
     - Window active.
   * - [4]
     - ``RELEASE``
     - W1P
     - Release the window, in the mode given by ``DISCARD`` of the same write.
   * - [5]
     - ``DISCARD``
     - W1P qualifier
     - With ``RELEASE``: 1 discards the window's lines, 0 keeps them. Reads 0.
   * - [8]
     - ``BUSY``
     - RO, 0
     - A discard release of this window is running.

Rules, in the execute cycle *E* of a write:

- While ``BUSY`` = 1 every write to ``CAR_CTRL(n)``, ``CAR_BASE_*(n)`` and ``CAR_SIZE(n)`` is
  ignored. While ``EN`` = 1 writes to ``CAR_BASE_*(n)`` and ``CAR_SIZE(n)`` are ignored (a
  window is moved only while it is off).
- ``RELEASE`` = 0: ``EN`` takes the written value. Clearing ``EN`` this way is a release
  that keeps the lines.
- ``RELEASE`` = 1, ``DISCARD`` = 0 (release keeping the lines): ``EN`` becomes 0 from
  *E* + 1; the written ``EN`` bit is ignored. The window's lines are from then on ordinary
  dirty lines in their locked ways.
- ``RELEASE`` = 1, ``DISCARD`` = 1, with ``EN`` = 1 (release discarding the lines): ``BUSY``
  becomes 1 from *E* + 1. The register block then starts, in the first cycle in which the
  maintenance engine is idle (``MAINT_STATUS.BUSY`` = 0) and no APB access executes, the
  maintenance command *invalidate, address range, include locked* over the window's lines
  (first line = base with bits [``LOG2``-1:6] zero, last line = base with those bits one),
  exactly as a software ``MAINT_CMD`` start would (``MAINT_STATUS.BUSY`` is 1 while it
  runs, ``DONE`` and ``IRQ_RAW.MAINT_DONE`` are set at its completion). At that completion
  ``EN`` and ``BUSY`` become 0 together. A discard release of a window with ``EN`` = 0
  does nothing. While a discard release waits or runs, a software ``MAINT_CMD`` start is
  refused as usual when ``MAINT_STATUS.BUSY`` = 1; one that executes before the release
  starts runs first.

``LOCK_STATUS`` (0x340)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 12 58

   * - Bits
     - Field
     - Type, reset
     - Set by
   * - [0]
     - ``NOWAY``
     - W1C, 0
     - a window access that found no free locked way (an error event of kind
       ``ERR_LOCK_NOWAY``)
   * - [1]
     - ``SHUT_REFUSED``
     - W1C, 0
     - a way shutdown refused because the way is locked or is the last unlocked way on
   * - [2]
     - ``WAYS_REFUSED``
     - W1C, 0
     - a refused ``LOCK_WAYS`` write
   * - [3]
     - ``MAINT_LOCKED``
     - W1C, 0
     - a maintenance completion with ``MAINT_STATUS.LOCKED`` = 1
   * - [8]
     - ``CAR_ACTIVE``
     - RO
     - some ``CAR_CTRL(n).EN`` is 1

Each W1C bit is set in the cycle after its event (a set and a clear in one cycle: the set
wins). **Interrupt**: ``IRQ_RAW`` bit 7 (``IRQ_LOCK_ERR_BIT``) is set by every event that
sets one of ``LOCK_STATUS`` bits [3:0], in the same cycle as that bit. ``IRQ_ENABLE`` bit 7
resets to 1. Bits 8 to 10 belong to other features; ``NUM_IRQ`` = 11.

Error log: ``LOCK_ERR_INFO`` (0x344) to ``LOCK_ERR_COUNT`` (0x350)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The log of ``ERR_LOCK_NOWAY`` events, with the rules of :doc:`registers` (Error logs and
counters) for one kind: ``LOCK_ERR_INFO`` [0] ``VALID``, [1] ``OVERFLOW``, [5:4] ``BANK``;
``LOCK_ERR_ADDR_LO`` bits [31:6] the line address bits [31:6]; ``_HI`` bits [7:0] the
address bits [39:32]. Writing 1 to ``LOCK_ERR_INFO`` bit 0 empties the log (``VALID``,
``OVERFLOW`` and the address to 0) and zeroes ``LOCK_ERR_COUNT``; no event valid in the
clear cycle or later is lost. ``LOCK_ERR_COUNT`` counts every event, saturating. The
generic logs of kinds 0 to 5 ignore kind ``ERR_LOCK_NOWAY``.

Maintenance command fields (``MAINT_CMD``, ``MAINT_STATUS``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The feature adds to the maintenance registers of :doc:`registers`:

- ``MAINT_CMD.OP`` = 3 is **fetch and lock** (``gib_pkg::MOP_FETCH_LOCK``). It is legal
  only with ``KIND`` = 0 (address range); a start with ``OP`` = 3 and another ``KIND`` is
  refused with PSLVERR (access rule 5).
- ``MAINT_CMD`` bit [8] ``INCL_LOCKED`` (RW, reset 0): the command also acts on locked
  lines (Maintenance, below). Stored and copied into the command like ``OP``.
- ``MAINT_STATUS`` bit [4] ``LOCKED`` (W1C, reset 0, loaded with ``DONE`` like ``ERROR``):
  some line was left unchanged because it is locked or a window line, or some line of a
  fetch and lock is not locked at the end, or a way shutdown was refused for lockdown.

Configuration record
--------------------

``gib_pkg::lock_cfg_t`` is the first field (``lock``) of ``gib_pkg::cfg_regs_t``. The
register block precomputes the compare masks, so that the banks need no decoder:

.. code-block:: text

   ways          [MAX_WAYS]             LOCK_WAYS.WAYS
   fill_en, fill_part_en, fill_win_en   LOCK_FILL
   fill_part     [PART_IDX_W]           LOCK_FILL.PART folded
   fill_base     [LINE_ADDR_W]          line address of the fill window base
   fill_mask     [LINE_ADDR_W]          1 = line-address bit compared (bits >= LOG2 - 6)
   car_en        [LOCK_WINDOWS]         CAR_CTRL(n).EN
   car_base      [LOCK_WINDOWS][LINE_ADDR_W]
   car_mask      [LOCK_WINDOWS][LINE_ADDR_W]

A line address *la* is in window *n* when ``car_en[n]`` and
((*la* XOR ``car_base[n]``) AND ``car_mask[n]``) = 0. Since ``LOG2`` >= 12, the mask never
covers line-address bits [5:0], so the compare never needs the bank bits of the address
(which the bank hash folds); it uses only tag and set bits.

Window check in the tag pipeline
--------------------------------

``gib_lock_check`` (one per bank, in ``gib_tag_pipe``) computes, for the pass in T2, from
registers only (the T2 line address and the T2 tag RAM output):

- ``car``: the pass's line address is in some active window (lookups and maintenance
  line steps);
- ``lfill``: the pass is a lockdown fill candidate (``fill_en`` and (``fill_part_en`` and
  partition = ``fill_part``, or ``fill_win_en`` and the address in the fill window)); it is
  not a lockdown fill when ``car`` is set;
- ``winm[w]``, per way *w*: the address rebuilt from way *w*'s tag and the set is in some
  active window.

These three are registered at the end of T2 (one XOR, AND and OR-reduce of at most 28
bits per window, in parallel with the tag compare). At T3, ``win[w]`` = ``winm[w]`` AND
the way's valid flag (parity good, live) AND ``L[w]``: the window lines of the set. ``car``,
``lfill`` and ``win`` are registered again into T4. No 64-bit compare or add is made; the
check adds no cycle to any pass. A lock or window register changed while a pass is in T2
to T4 may apply to that pass either way (Ordering).

Allocation rules
----------------

At T4 the allowed victim ways of an allocation are, with ``E`` the allocatable ways of
:doc:`maint` (Ways, enables and partitions: on, enabled, with the every-way-disabled
fallback) and ``P`` the request partition's mask:

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Allocation
     - Allowed ways
     - When none is allowed
   * - ordinary (miss, full-line write miss, prefetch, and a lockdown fill candidate with
       ``LOCK_FILL.EN`` = 0)
     - ``P`` AND ``E`` AND NOT ``L``, AND NOT ``R``; when ``P`` AND ``E`` AND NOT ``L`` is
       empty: ``E`` AND NOT ``L`` AND NOT ``R``; when ``E`` AND NOT ``L`` is empty: ``ON``
       AND NOT ``L`` AND NOT ``R``
     - replay until a fill is written (``WAIT_FILL``), as today
   * - lockdown fill (``lfill``, demand request or fetch and lock)
     - ``ON`` AND ``L`` AND NOT ``win`` AND NOT ``R`` (partition mask and ``WAY_ENABLE``
       not applied)
     - if ``ON`` AND ``L`` AND NOT ``win`` is empty: a demand request allocates as an
       ordinary miss; a fetch and lock step ends with ``LOCKED``. Otherwise (all such ways
       reserved): replay (``WAIT_FILL``) or, for a step, retry
   * - cache-as-RAM zero-fill (``car``)
     - ``ON`` AND ``L`` AND NOT ``valid`` AND NOT ``R``: an *invalid* locked way only
     - error ``ERR_LOCK_NOWAY`` (Errors)

Within the allowed ways ``gib_plru`` picks the lowest invalid way, else walks the tree
(unchanged). A cache-as-RAM zero-fill never evicts a line, so it never writes back. A
lockdown fill may evict a locked line that is not a window line (a dirty one is written
back through the victim buffer, as any victim). Ordinary allocations never take a locked
way, so locked lines survive any amount of other traffic; only a lockdown fill or fetch
and lock in the same set, an invalidate with ``INCL_LOCKED``, a tag parity error, or an
uncorrectable word in a clean locked line outside the windows (refetched) removes one.

The refusal rules of ``LOCK_WAYS`` and of way shutdown keep ``ON`` AND NOT ``L`` non-empty,
so an ordinary miss always has a way. Prefetches are ordinary allocations; a prefetch whose
line is in a window is dropped at T3 (hit or miss), so no prefetch reads a window address.

Zero-fill path
--------------

A lookup (new request or replay) with ``car`` set that misses in the tags at T3 and has
no pending MSHR and no victim entry for its line (those hazards act as usual) takes action
``ACT_CAR_FILL`` instead of ``ACT_ALLOC`` or ``ACT_FULL_WR`` (whatever ``AxCACHE`` says:
window accesses always allocate):

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Request
     - ``ACT_CAR_FILL``
   * - read, exclusive read
     - needs hit read buffer room (else ``WAIT_RSP``). At T4 the line is installed in the
       chosen way: tag valid, dirty, not prefetched, latency 0; PLRU MRU; dirty-line count
       + 1. D2 answers the read with data zero, ``OKAY`` (``EXOKAY`` for an exclusive read,
       which arms the monitor as a read that allocates does) and stages the data-array
       write of the all-zero line (every word encoded).
   * - write, armed exclusive write (full line or partial)
     - needs hit write buffer room (else ``WAIT_RSP``). T4 as for a read. D1 reads the
       write data buffer entry; D2 stages the line: each byte with its strobe set from the
       write data, every other byte zero, every word encoded; it answers ``OKAY``
       (``EXOKAY`` when exclusive) and frees the entry. The monitor is disarmed for the
       line as for any performed write.
   * - atomic
     - T4 installs the zero line as above, without a response, and writes the atomic into
       the replay queue (``WAIT_NONE``), keeping its write data buffer entry; it comes back,
       hits the zero line and executes as an atomic hit (:doc:`atomic`).
   * - tracking read of the snoop filter (ReadShared, ReadClean, ReadNotSharedDirty,
       ReadUnique, CleanUnique, MakeUnique)
     - needs hit read buffer room as a read (for ``ERR_LOCK_NOWAY``). T4 installs the zero
       line as above, without a response, and writes the read into the replay queue
       (``WAIT_NONE``); it comes back, hits the zero line and is answered as a tracking read
       hit: data zero (or the bytes written since), under a grant, with the requester made a
       holder in the directory (:doc:`snoop`, Decisions at T3), so a later write of another
       agent to the line snoops the L1 first.
   * - prefetch
     - dropped (``ACT_DROP``).
   * - exclusive write not armed
     - unchanged: ``ACT_RESP``, ``OKAY``, nothing written.

The pass sets ``blk`` and ``sset`` at T3 like a full-line write. No MSHR, no fill RAM, no
memory read and no victim is involved. The bank sends no prefetch event for a pass with
``car`` set (window traffic does not train the prefetcher). In the performance counters a
zero-fill, and a window access answered ``ERR_LOCK_NOWAY``, count as a miss (each demand
flit is counted once, as a hit or a miss; an atomic's zero-fill is not counted, its
execution after the replay counts as a hit; a tracking read's zero-fill counts as a miss and
its hit after the replay as a hit, as for its fetch outside a window); a hit on a window line
counts as a hit. A read that zero-fills takes the cycles of a read hit: six cycles from
``req_i.valid`` to half 0 on ``rd_ret_o`` on an otherwise idle bank; a tracking read is
answered by its hit after the replay, a few cycles later.

Writeback suppression
---------------------

A window line is dirty from its zero-fill on, and nothing writes it to memory while its
window is active:

- no victim selection can choose it (ordinary allocation excludes ``L``; lockdown fill
  excludes ``win``; zero-fill takes invalid ways only);
- a maintenance clean, clean-invalidate or way shutdown never writes it back (Maintenance);
- the quiesce clean skips it and the Q-channel denies a quiesce that would need it cleaned
  (Q-channel).

A window line that was installed clean (loaded by lockdown fill or fetch and lock before
its window was enabled) is treated as dirty for errors: an uncorrectable word in it is
never refetched (Errors). The rule is by address: an access whose line address is in an
active window (``op_t.car``) never sends its line back as a refetch, in whichever way the
line is, since the memory may not be up. Bound checker ``gib_lock_chk`` asserts that no
victim buffer entry is allocated for a way of ``win`` at T4.

Release
-------

Keep (``RELEASE`` with ``DISCARD`` = 0, or ``EN`` written 0): from *E* + 1 the window's
lines are no longer window lines: ordinary dirty lines in locked ways. A clean of their
addresses (or a whole-cache clean, or a quiesce clean) writes them back and keeps them
valid; after ``LOCK_WAYS`` clears their ways they are evicted and written back like any
line. Discard (``RELEASE`` with ``DISCARD`` = 1): the range invalidate with
``INCL_LOCKED`` of ``CAR_CTRL`` above makes every valid line of the window invalid without
writing anything back, in locked and unlocked ways; then the window turns off. Software
does not access the window while a discard release runs (an access between the
invalidate of its line and the end would zero-fill it again).

Maintenance
-----------

A maintenance operation (:doc:`maint`) covers a set of ways in each set it visits (the
hit way of a line step; the set pass's ways). The feature removes ways from that set at
T4 (``gib_tag_exec``), per operation and ``INCL_LOCKED`` (*I*):

.. list-table::
   :header-rows: 1
   :widths: 26 37 37

   * - Operation
     - *I* = 0
     - *I* = 1
   * - clean
     - window lines skipped (no status)
     - window lines skipped (no status)
   * - invalidate
     - locked lines skipped, ``LOCKED``
     - acts on every line, window lines included (their data is discarded)
   * - clean-invalidate
     - locked lines skipped, ``LOCKED``
     - window lines skipped, ``LOCKED``; other locked lines cleaned and invalidated
   * - fetch and lock (range only)
     - below
     - below (no difference)

So a locked line that is not a window line is cleaned by every clean (it stays valid and
locked), and a window line is written back by nothing. "Skipped" means the way is left out
of the pass's covered ways: not written back, not invalidated; when a skipped way held a
valid line and the table says ``LOCKED``, the bank reports ``locked`` with its completion
(``gib_pkg::maint_done_t.locked``), which the engine ORs over the command into
``MAINT_STATUS.LOCKED``. The quiesce clean and the way shutdown sweep follow the clean and
clean-invalidate rows with *I* = 0 (a shutdown way is never locked, below).

A skipped window line stays dirty and stays in its bank's dirty-line count: ``PWR_STATUS.CLEAN``
of a bank that holds one reads 0 after any clean. A whole-bank sweep recounts the dirty lines
only if no window was active while it ran (:doc:`bank`, Events, status and power), so a
whole-cache clean with a window active never makes a bank with dirty window lines read clean,
and the quiesce clean that follows the window's release (kept lines) writes them back.

**Fetch and lock by range.** The engine sends each line of the range as an
``MSCOPE_LINE`` step with ``op`` = ``MOP_FETCH_LOCK`` to its home bank. In the bank a step
on line *a*:

1. waits as any line step for a pending MSHR and a victim entry of *a* (``WAIT_MSHR``,
   ``WAIT_VB``) and retries on a same-set hazard or lock;
2. if *a* is in a window (``car``): completes with ``locked`` and no memory read;
3. if *a* hits in a locked way: completes (nothing to do);
4. if *a* hits in an unlocked way: clean-invalidates that way (writes it back if dirty)
   and is issued again (it then misses, after the writeback's response if there was one);
5. if *a* misses and the step has already fetched once: completes with ``locked`` (the
   fill failed, or the line was taken out meanwhile);
6. if *a* misses: allocates an MSHR like a prefetch (only with more free MSHRs than
   ``CFG.mshr_demand_reserve``; otherwise retries), with the lockdown fill rule (a dirty
   victim needs a victim entry, else waits for one; no lockdown way at all: completes with
   ``locked``), with no target (``gib_pkg::OP_LOCK_FETCH``; demand requests to the line
   may merge into it as secondary targets), then waits for that MSHR's release and is
   issued again, so that it completes at step 3 once the fill is installed. A memory read
   error is logged by the memory interface (``ERR_MEM_READ``) and the line is not
   installed (step 5).

A fetch and lock sends no prefetch event and no demand miss event. Its throughput is that
of a line step that allocates: bounded by the memory latency, one line in flight per bank
(``STEPS`` = 1).

Way shutdown refusal
--------------------

The engine refuses (at ``DECODE``, completing at once with ``ERROR`` = 1, ``LOCKED`` = 1,
no bank operation, ``LOCK_STATUS.SHUT_REFUSED``) a way shutdown of way *w* when ``L[w]``
= 1, or when every other way of the configuration is off or locked (the last unlocked way
that is on). A way power-up is not affected. Software unlocks a way (with no window
active) before shutting it down.

Q-channel and locked dirty lines
--------------------------------

No dirty line is lost on a quiesce:

- Policy *retention* (``Q_POLICY.CLEAN_FIRST`` = 0): unchanged; locked and window lines,
  dirty or not, stay in the retained RAMs.
- Policy *clean first* (``CLEAN_FIRST`` = 1) with no window active: the quiesce clean
  cleans every dirty line, locked ones included (they stay valid).
- Policy *clean first* with some window active: the controller **denies** the request
  (``QDENY``, from its request-hold state, as for a pending request under
  ``DENY_PENDING``), since a window line can be neither written back nor dropped. It
  accepts a later request once the windows are released. A window enabled while the
  quiesce clean runs leaves its lines dirty: if it is released again before the sequencer
  is back in its request-hold state, the request is denied all the same, since a bank
  still holds a dirty line after the clean (:doc:`power`, Quiesce sequence).

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 26 30 26 18

   * - Case
     - Response and effect
     - Log
     - Interrupt
   * - window access (read, write, exclusive, atomic) misses and no locked way is free in
       its set (``ON`` AND ``L`` AND NOT ``valid`` AND NOT ``R`` empty)
     - ``SLVERR`` (read: every 128-bit granule, data zero; write, exclusive write, atomic:
       ``SLVERR`` on B, and the read return of an atomic that returns data); nothing
       installed, write data dropped, monitor unchanged
     - ``ERR_LOCK_NOWAY`` (kind 6): ``LOCK_ERR_*``, ``LOCK_STATUS.NOWAY``,
       ``LOCK_ERR_COUNT``
     - bit 7
   * - uncorrectable word in a window line (read, partial write, atomic)
     - as a dirty line (:doc:`errors`): ``SLVERR`` on the granules holding the word, word
       poisoned by a rewrite; a partial write into the word answers ``SLVERR`` and leaves
       it; never refetched
     - ``ERR_ECC_UNCORR``
     - bit 1
   * - correctable word in a window line
     - corrected data returned; line rewritten in the data array (no memory write)
     - ``ERR_ECC_CORRECTED``
     - bit 0
   * - way shutdown of a locked way or of the last unlocked way
     - command completes at once, ``ERROR`` = 1, ``LOCKED`` = 1, nothing changed
     - ``LOCK_STATUS.SHUT_REFUSED``
     - bit 7
   * - invalidate or clean-invalidate meeting a locked line without ``INCL_LOCKED``, or a
       window line with clean-invalidate and ``INCL_LOCKED``; fetch and lock leaving a line
       not locked
     - those lines unchanged (or not locked); ``MAINT_STATUS.LOCKED`` = 1 with ``DONE``
     - ``LOCK_STATUS.MAINT_LOCKED``
     - bit 7
   * - ``LOCK_WAYS`` write refused
     - register unchanged; no PSLVERR
     - ``LOCK_STATUS.WAYS_REFUSED``
     - bit 7
   * - quiesce request, clean-first policy, a window active
     - ``QDENY``
     - none
     - none

``ERR_LOCK_NOWAY`` events travel on the bank's ``gib_err_if`` (field ``line_addr`` the
line, ``bank``, ``way`` 0, ``word`` 0, ``syndrome`` 0), through the bank's error event
queue, like ECC events (at most one per pass, at D2; the pass has no data read, so it
never meets an ECC event of its own).

At T4 a zero-fill that finds no free way becomes ``ACT_LOCK_ERR``: no tag, PLRU, MSHR or
victim action; its response room was reserved at T3 as for ``ACT_CAR_FILL``; D2 pushes
the ``SLVERR`` responses, frees the write data buffer entry (an atomic's too) and sends
the error event.

Ordering and hazards
--------------------

- A zero-fill is a tag-writing pass (``blk``, ``sset``): a younger pass to the set
  replays, so a second access to the same line in flight sees the installed line and
  hits. Per-line order through the replay queue is unchanged.
- Registers are live. Software changes ``LOCK_WAYS``, ``LOCK_FILL``, and the window
  registers only while no access to the lines concerned is outstanding; an access issued
  after the APB write completed sees the new value. An MSHR allocated as a lockdown fill
  installs into its reserved locked way even if the mode is turned off before the fill.
- A line of a window address that is present in an unlocked way when the window is
  enabled is an ordinary line and may be written back; software invalidates the window's
  range before enabling it (after reset the cache is empty).
- A lock mask that loses a bit while a window is active is refused; a window enabled
  while ``LOCK_WAYS`` is 0 answers every miss with ``ERR_LOCK_NOWAY``.
- The window check uses the tags read at T1; a pass whose tags are stale replays (as
  today) and checks again.

Boot flow (software)
--------------------

The driver function ``gib_l2c_car_boot_begin`` / ``gib_l2c_car_boot_end`` (``sw/``) runs
these steps. Before DRAM is up the memory controller must not be accessed at all:

1. After reset, wait for the tag sweep (``PWR_STATUS``). Keep the prefetcher off
   (``PF_CTRL.EN`` = 0) and issue no access outside the windows.
2. Write ``LOCK_WAYS`` with the ways to lock (at least one way per line of the windows in
   each set; the capacity of a window per locked way is
   ``NUM_BANKS`` x ``sets_per_bank`` x 64 bytes: main 64 KiB, smallest 8 KiB).
3. Write ``CAR_BASE_LO/HI(n)``, ``CAR_SIZE(n)``, then ``CAR_CTRL(n).EN`` = 1 for each
   window (stack, data).
4. Run from the windows: every line's first access zero-fills it; a window larger than
   the locked capacity of a set answers ``SLVERR`` on the extra lines
   (``LOCK_STATUS.NOWAY``).
5. DRAM is up: release each window keeping its lines (``CAR_CTRL(n)`` ``RELEASE`` = 1,
   ``DISCARD`` = 0), or discarding them (``DISCARD`` = 1, then wait for ``BUSY`` = 0).
6. Clean the released ranges (``MAINT_CMD`` clean, ``KIND`` = 0) to copy the image into
   DRAM, wait for ``DONE``; then write ``LOCK_WAYS`` = 0 to return the ways to ordinary
   allocation (or keep them locked for code loaded by fetch and lock).

Implementation
--------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Unit
     - Change
   * - ``gib_pkg``
     - ``lock_cfg_t`` (first field of ``cfg_regs_t``), ``LOCK_WINDOWS``,
       ``MOP_FETCH_LOCK`` = 3, ``OP_LOCK_FETCH`` = 6, ``ERR_LOCK_NOWAY`` = 6,
       ``maint_req_t.incl_locked``, ``maint_done_t.locked``
   * - ``gib_bank_pkg``
     - ``ACT_CAR_FILL`` = 14, ``ACT_LOCK_ERR`` = 15; ``op_t.car`` (the pass is in a
       window); ``mstep_res_t`` ``locked`` and ``fetch``
   * - ``gib_lock_check`` (new)
     - window check (T2 compare, T3 and T4 registers)
   * - ``gib_tag_hazard``
     - T3 rows above (zero-fill, prefetch drop, fetch and lock marks ``blk``/``sset``)
   * - ``gib_tag_exec``
     - allowed ways, zero-fill install, no-way error, maintenance way removal, fetch and
       lock allocation, atomic and tracking read replay after their zero-fill
   * - ``gib_bank_post``
     - zero data for ``ACT_CAR_FILL``, ``SLVERR`` for ``ACT_LOCK_ERR``, error event, window
       lines never refetched
   * - ``gib_bank_maint``
     - ``MOP_FETCH_LOCK`` line steps (fetched flag, MSHR wait), ``INCL_LOCKED``, ``locked``
       completion
   * - ``gib_maint_engine``
     - way shutdown refusal, ``INCL_LOCKED`` and ``locked`` through, fetch and lock as a
       range
   * - ``gib_pwr_seq``
     - deny under clean-first with a window active
   * - ``gib_regs_lock`` (new), ``gib_regs_file``, ``gib_regs_maint``
     - registers of this chapter, release discard command, ``MAINT_CMD`` fields
   * - ``sw/``
     - register definitions, driver functions, boot flow sequence

Limitations
-----------

- A tag parity error in a window line invalidates it (:doc:`errors`); its data is lost and
  the next access zero-fills it again. The parity event is logged (``ERR_TAG_PARITY``,
  bit 3); nothing marks the line's loss to the window.
- Two windows; their sizes are powers of two with aligned bases.
- A fetch and lock holds one line in flight per bank.
- ``LOCK_WAYS`` is not checked against a way shutdown in progress: software does not lock a
  way between the start of its shutdown and its ``DONE`` (the shutdown sweep would leave the
  newly locked lines in a way that then loses power).
- A fetch and lock that finds no free MSHR above the demand reserve retries at once (the
  step unit has no wait for "any MSHR"): it spins through T1 at the step rate, alternating
  with demand requests, until an MSHR is free.

Verification
------------

Tests (written from this chapter by the verification engineer, registered in
``dv/tests/mk/dvtop_lock.mk`` in both configurations) and checkers are listed in
:doc:`testplan` (Way lockdown and cache-as-RAM). Until they exist the rows there are
marked planned.

Built with the RTL (by the designer, as unit-level checks):

- ``bank_lock`` and ``bank_lock_client`` (bank testbench, ``dv/tests/mk/banktb.mk``): two
  locked ways, a window over every set of the bank: zero-fill without a miss request,
  writes kept, no re-miss and no writeback under ordinary traffic, ``SLVERR`` and two
  ``ERR_LOCK_NOWAY`` events when no locked way is free, a refused invalidate (``locked``), a
  clean that writes nothing back, fetch and lock into the free locked way surviving
  thrashing, and after a keep release every window line written back by a clean, with the
  data the testbench's reference expects.
- ``gib_lock_chk`` (``dv/assert/bank/``, bound to every ``gib_tag_pipe``): no window line to
  the victim buffer, no writeback by a window lookup, ordinary allocations never in a
  locked way, lockdown fills only in locked ways without window lines, a zero-fill in
  exactly one invalid locked way, maintenance tag writes on window lines only for an
  invalidate with ``INCL_LOCKED``, the T4 window flag consistent.
- ``gib_maint_lock_chk`` (``dv/assert/maint/``, bound to every ``gib_maint_engine``): no
  shutdown of a locked or last unlocked way reaches a bank; a refusal completes with
  ``ERROR`` and ``LOCKED``.
