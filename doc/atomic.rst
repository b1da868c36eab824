Atomics and exclusives unit
===========================

.. contents::
   :local:
   :depth: 2

Every bank has one atomics and exclusives unit, ``gib_atomic_unit``. It executes the AXI5
atomic transactions of :ref:`atomic-flits` at the home bank of their line, under a line lock,
as read, compute and write, and it holds the bank's exclusive monitor (AMBA AXI Protocol
Specification, section A7.2, Exclusive accesses, and section A7.4, Atomic transactions). The
bank's tag pipeline decides when an atomic executes and reads and corrects the line; the unit
computes the new line and writes it into the data array in a reserved slot. This chapter is
the specification of both the unit and its connection to the bank (`Integration with the
bank`_), and it is the source from which the reference model and the tests of atomics and
exclusives are written.

Structure
---------

.. list-table:: Modules (``rtl/atomic/gib_atomic.f``)
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Function
   * - ``gib_atomic_unit``
     - Wrapper with ``CONFIG`` and ``CFG``: legality check, atomic schedule (lock, write
       slot, data array write), the atomic fetch table and the submodules below.
   * - ``gib_atomic_alu``
     - The computation: byte order, arithmetic and logic on one 64-bit lane, compare and
       swap on the 32-byte half line that holds the container, placement into the line.
       Two compute stages; one line register holds the line from D2 to A3.
   * - ``gib_atomic_lock``
     - Line lock entries (``LOCK_ENTRIES``, default 2): set at T3, compare ports for the
       T3 hazard check and the T4 victim selection, release.
   * - ``gib_atomic_fetch``
     - Atomic fetch table: one entry per write data buffer entry, for atomics that fetch
       their line on a miss (`Line lock and hazards`_).
   * - ``gib_excl_monitor``
     - ``CFG.excl_entries`` monitor entries in flops: lookup, arm, disarm, maintenance
       invalidate, tag parity error's set, oldest-first replacement, the arm event to the other banks and the
       clear by theirs.

Operations
----------

Notation for one atomic flit (``line_req_t`` with ``op`` = ``OP_ATOMIC``): ``L[b]`` is byte
*b* of the line before the atomic, after ECC correction; ``P[b]`` is byte *b* of its write
data (``line_wdata_t.data``); ``s`` = ``size``; ``f`` = ``byte_first``; ``l`` = ``byte_last``;
``O`` = 2\ :sup:`s` (outbound size in bytes); ``I`` (inbound size) = ``O`` except for
AtomicCompare, where ``I`` = ``O``/2. The target bytes are ``T`` = [``f``, ``f`` + ``I`` - 1].
``e`` = ``atop[3]`` (endianness; Store and Load only). The write strobes
``line_wdata_t.strb`` are not used: the unit derives every byte mask from ``size``,
``byte_first`` and ``atop`` (the port sets the strobes to the container, :ref:`atomic-flits`).

Legal forms
~~~~~~~~~~~

An atomic flit is legal exactly when all of these hold (the port sends only legal ones; the
bank checks again, although an illegal flit at the bank is unreachable from a correct
port):

- ``atop[5:4]`` is not ``00``; if ``atop[5:4]`` = ``11``, ``atop`` is ``110000``
  (AtomicSwap) or ``110001`` (AtomicCompare);
- AtomicStore, AtomicLoad, AtomicSwap: ``s`` <= 3 (1, 2, 4 or 8 bytes) and ``f`` is a
  multiple of ``O``;
- AtomicCompare: 1 <= ``s`` <= 5 (2 to 32 bytes outbound) and ``f`` is a multiple of ``I``;
- ``l`` = ``f`` + ``I`` - 1.

Then the ``O``-byte container [``f`` AND NOT (``O``-1), that + ``O`` - 1] lies in one line
and in one 32-byte half of it (``half`` = ``f[5]``). Length and burst type are not in the
flit: the port has already checked ``AWLEN``, ``AWSIZE`` and ``AWBURST`` against the AXI rules
(:ref:`atomic-flits`, Decision (legal atomics)) and refuses the rest itself.

**Decision (illegal atomic at the bank).** An illegal atomic flit is answered at T3 without
lock and without write (``ACT_RESP``): SLVERR on B and, when ``atop[5:4]`` is not ``01``, on
every response of the read return, with data zero. The monitor is not changed.

**Decision (reserved AWATOP of type 11).** An atomic returns read data exactly when
``AWATOP[5]`` is 1: AtomicLoad (``10eooo``), AtomicSwap (``110000``), AtomicCompare
(``110001``) and every reserved encoding of type ``11`` (``AWATOP[5:4]`` = ``11`` with
``AWATOP[3:0]`` other than ``0000`` and ``0001``). Type ``11`` is the type of AtomicSwap and
AtomicCompare, both of which return data on R (AMBA AXI Protocol Specification, section
A7.4, Atomic transactions), so a manager that issued it waits for R beats as well as for B;
a reply on B alone would leave that manager waiting, and its ID in use, for ever. A reserved
encoding is illegal (`Legal forms`_): the port answers it itself, without a flit and
without any write (its W beats are taken and discarded), with SLVERR on B and on every R
beat, data zero. It gets ``AWLEN`` + 1 R beats of the bus width, as an AtomicSwap would
(only AtomicCompare returns half its outbound data); the port chapter gives this count for
every illegal atomic with read data (:doc:`port`, AW stage). At the bank the same rule holds
for an illegal flit, which a correct port never sends: its read return is sent when
``atop[5]`` is 1.

**Decision (non-cacheable AWCACHE).** The memory type is legal whatever ``AWCACHE`` says:
the line request does not carry ``AWCACHE`` (only reads carry ``read_alloc``), every port
reaches memory only through this cache, and an atomic is executed in the cache with
write-allocate like a write (:doc:`errors`, "AxCACHE non-modifiable or non-bufferable":
served as normal cacheable memory). The home bank is the one point through which every
manager reaches the line, so performing the atomic there is observed by all of them.

Results
~~~~~~~

``old`` and ``op`` are the target bytes of ``L`` and ``P`` read as unsigned integers of
8\ ``I`` bits. Little-endian (``e`` = 0): ``old`` = sum over *k* of ``L[f+k]`` x 256\ :sup:`k`.
Big-endian (``e`` = 1): ``old`` = sum over *k* of ``L[f+k]`` x 256\ :sup:`I-1-k` (the byte at
the lowest address is the most significant). The new value is written back into ``T`` with
the same byte order; bytes outside ``T`` never change.

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - ``atop``
     - New value of ``T``
     - Returned
   * - AtomicStore ``01eooo``
     - ``F(old, op)``
     - B only
   * - AtomicLoad ``10eooo``
     - ``F(old, op)``
     - R: the original line ``L``; B
   * - AtomicSwap ``110000``
     - ``P[T]``
     - R: ``L``; B
   * - AtomicCompare ``110001``
     - ``P[T XOR I]`` if ``L[T]`` = ``P[T]`` byte for byte, else ``L[T]`` unchanged
     - R: ``L``; B
   * - reserved ``11xxxx`` (not ``110000``, ``110001``)
     - not performed (illegal): no byte written
     - R: ``AWLEN`` + 1 beats, SLVERR, data zero; B SLVERR (answered by the port)

``F`` by ``ooo`` = ``atop[2:0]``: ADD ``(old + op) mod 2^(8I)``; CLR ``old AND NOT op``; EOR
``old XOR op``; SET ``old OR op``; SMAX, SMIN: the larger, smaller of the two as two's
complement numbers of 8\ ``I`` bits; UMAX, UMIN: the larger, smaller as unsigned numbers. When
the two are equal either is the result. CLR, EOR and SET do not depend on ``e``.

AtomicCompare: the compare value is ``P`` at the target bytes ``T``; the swap value is ``P``
at the other half of the container, bytes ``T XOR I`` = [``f`` XOR ``I``, ``l`` XOR ``I``]:
the upper half when ``f`` is a multiple of ``O``, the lower half otherwise (AMBA AXI
Protocol Specification, section A7.4, Atomic transactions, Transaction structure). Equality
is byte for byte, so it does not depend on endianness, and the swap value is copied byte for
byte.

The read return of AtomicLoad, AtomicSwap and AtomicCompare is the whole original line
``L`` in both halves (``rd_ret_t``), responses OKAY; the port sends the inbound bytes ``T``
on R in its byte lanes by address. AtomicStore has no read return. Every atomic gets one
write done, OKAY (also when a compare does not match: the AXI specification gives the
outcome of the compare only through the returned data). A performed atomic always writes
the line back into the data array; AtomicStore, AtomicLoad and AtomicSwap set the dirty bit at
their T4, an AtomicCompare only when its compare matches (`Pipeline and timing`_, dirty step).

**Decision (failed AtomicCompare).** A failed AtomicCompare changes no byte of the line and
does not make it dirty: the line's memory image is unchanged, so a clean line stays clean and
is never written back for it (AMBA AXI Protocol Specification, section A7.4, Atomic
transactions: the location is updated only when the compare value matches). Its A3 write still
rewrites the same bytes, re-encoded, into the data array, as a scrub does: a correctable word
found by its read is repaired (:doc:`errors`, correctable data error: line rewritten). The
outcome is known only at A2, after the atomic's own T4, so an AtomicCompare's T4 leaves the
dirty bit as it is and a dirty step in its write slot sets it when the compare matched.

Worked examples
~~~~~~~~~~~~~~~

Bytes are listed in address order, lowest first, in hexadecimal; "T" is the target.

.. list-table:: 4-byte Store or Load at ``f`` = ``0x08`` (``s`` = 2), ``L[8..11]`` =
   ``F0 00 00 80``, ``P[8..11]`` = ``20 00 00 01``
   :header-rows: 1
   :widths: 10 10 26 26 28

   * - ``ooo``
     - ``e``
     - ``old``, ``op``
     - ``F``
     - New ``L[8..11]``
   * - ADD
     - 0
     - ``0x800000F0``, ``0x01000020``
     - ``0x81000110``
     - ``10 01 00 81``
   * - ADD
     - 1
     - ``0xF0000080``, ``0x20000001``
     - ``0x10000081``
     - ``10 00 00 81``
   * - CLR
     - 0 or 1
     - as above
     - ``0x800000D0`` (LE)
     - ``D0 00 00 80``
   * - EOR
     - 0 or 1
     - as above
     - ``0x810000D0`` (LE)
     - ``D0 00 00 81``
   * - SET
     - 0 or 1
     - as above
     - ``0x810000F0`` (LE)
     - ``F0 00 00 81``

.. list-table:: 4-byte Store or Load at ``f`` = ``0x08``, ``L[8..11]`` = ``01 00 00 80``,
   ``P[8..11]`` = ``80 00 00 01``
   :header-rows: 1
   :widths: 10 10 26 26 28

   * - ``ooo``
     - ``e``
     - ``old``, ``op``
     - ``F``
     - New ``L[8..11]``
   * - SMAX
     - 0
     - ``0x80000001``, ``0x01000080``
     - ``0x01000080`` (op)
     - ``80 00 00 01``
   * - SMAX
     - 1
     - ``0x01000080``, ``0x80000001``
     - ``0x01000080`` (old)
     - ``01 00 00 80``
   * - SMIN
     - 0
     - ``0x80000001``, ``0x01000080``
     - ``0x80000001`` (old)
     - ``01 00 00 80``
   * - SMIN
     - 1
     - ``0x01000080``, ``0x80000001``
     - ``0x80000001`` (op)
     - ``80 00 00 01``
   * - UMAX
     - 0
     - ``0x80000001``, ``0x01000080``
     - ``0x80000001`` (old)
     - ``01 00 00 80``
   * - UMAX
     - 1
     - ``0x01000080``, ``0x80000001``
     - ``0x80000001`` (op)
     - ``80 00 00 01``
   * - UMIN
     - 0
     - ``0x80000001``, ``0x01000080``
     - ``0x01000080`` (op)
     - ``80 00 00 01``
   * - UMIN
     - 1
     - ``0x01000080``, ``0x80000001``
     - ``0x01000080`` (old)
     - ``01 00 00 80``

For every row an AtomicLoad returns the line with ``L[8..11]`` as before the atomic; an
AtomicStore returns B only.

.. list-table:: Other sizes
   :header-rows: 1
   :widths: 30 8 32 30

   * - Atomic, ``f``
     - ``e``
     - ``L[T]``, ``P[T]``
     - New ``L[T]``
   * - 1-byte ADD, ``0x05``
     - 0 or 1
     - ``FF``, ``02``
     - ``01`` (wraps)
   * - 2-byte SMIN, ``0x02``
     - 0
     - ``00 80`` (-32768), ``01 00`` (1)
     - ``00 80``
   * - 2-byte SMIN, ``0x02``
     - 1
     - ``00 80`` (128), ``01 00`` (256)
     - ``00 80``
   * - 8-byte ADD, ``0x10``
     - 0
     - ``FF FF FF FF 00 00 00 00``, ``01 00 00 00 00 00 00 00``
     - ``00 00 00 00 01 00 00 00`` (carry across 32 bits)
   * - 8-byte ADD, ``0x10``
     - 1
     - as above (``old`` = ``0xFFFFFFFF00000000``, ``op`` = ``0x0100000000000000``)
     - ``00 FF FF FF 00 00 00 00``
   * - 8-byte UMAX, ``0x38``
     - 0
     - ``00 00 00 00 00 00 00 80``, ``01 00 00 00 00 00 00 00``
     - ``00 00 00 00 00 00 00 80`` (old)
   * - 8-byte UMAX, ``0x38``
     - 1
     - as above (``old`` = ``0x80``, ``op`` = ``0x0100000000000000``)
     - ``01 00 00 00 00 00 00 00`` (op)

.. list-table:: AtomicSwap and AtomicCompare
   :header-rows: 1
   :widths: 30 36 34

   * - Atomic (``s``, ``f``)
     - ``L``, ``P`` at the container
     - New ``L[T]``; returned
   * - Swap 8 bytes (3, ``0x38``)
     - ``L[38..3F]`` = ``11 22 33 44 55 66 77 88``, ``P[38..3F]`` = ``A0 A1 A2 A3 A4 A5 A6 A7``
     - ``A0 .. A7``; R returns ``L`` with ``11 .. 88``
   * - Swap 1 byte (0, ``0x07``)
     - ``L[7]`` = ``5A``, ``P[7]`` = ``C3``
     - ``C3``; R returns ``5A`` at byte 7
   * - Compare 2 bytes (1, ``0x04``), aligned
     - ``L[4]`` = ``7E``; ``P[4]`` = ``7E`` (compare), ``P[5]`` = ``99`` (swap)
     - match: ``L[4]`` = ``99``; ``L[5]`` unchanged
   * - Compare 2 bytes (1, ``0x05``), upper half
     - ``L[5]`` = ``7E``; ``P[5]`` = ``7E`` (compare), ``P[4]`` = ``99`` (swap)
     - match: ``L[5]`` = ``99``; ``L[4]`` unchanged
   * - Compare 16 bytes (4, ``0x18``), upper half
     - ``L[18..1F]`` = ``00 01 .. 07``; ``P[18..1F]`` = ``00 01 .. 07`` (compare),
       ``P[10..17]`` = ``F0 F1 .. F7`` (swap)
     - match: ``L[18..1F]`` = ``F0 .. F7``; ``L[10..17]`` unchanged
   * - Compare 16 bytes (4, ``0x18``), mismatch
     - as above but ``P[1F]`` = ``08``
     - no change; R returns ``00 .. 07`` at ``18..1F``; B OKAY
   * - Compare 32 bytes (5, ``0x20``), aligned
     - compare value ``P[20..2F]``, swap value ``P[30..3F]``, ``L[20..2F]`` equal to it
     - ``L[20..2F]`` = ``P[30..3F]``; ``L[30..3F]`` unchanged

Errors and ECC
--------------

The line is read and corrected by the bank (T4 to D2); the atomic executes only on a line
with no uncorrectable word.

- **Correctable word(s):** the atomic operates on the corrected line; its write re-encodes
  the whole line, so it also repairs the word (no separate scrub). Logged as
  ``ERR_ECC_CORRECTED`` by the bank's D2 as for any read.
- **Uncorrectable word in a clean line:** the atomic is sent back as a refetch through the
  scrub queue, as a read hit is (:doc:`bank`, Data array and ECC): the refetch invalidates
  the way, misses, fetches the line from memory and the atomic then executes on the fetched
  line. Nothing is answered before. Logged ``ERR_ECC_UNCORR``.
- **Uncorrectable word in a dirty line** (anywhere in the line, inside or outside the
  container): not performed, no write; SLVERR on B and, for Load, Swap and Compare, on all
  four responses of the read return (data: the line as read). A poison rewrite of the line
  is queued as for a read hit. Logged ``ERR_ECC_UNCORR``.
  **Decision:** the whole line, not only the container, decides, because the unit writes the
  whole line and would otherwise re-encode an uncorrectable word as good data. A dirty line
  with a poisoned word therefore fails every atomic until that word is wholly rewritten.
- **Memory read error on the atomic's own fetch:** SLVERR on B and on all responses of the
  read return (data zero), no write, nothing installed (the fill is not installed). Logged by
  the memory interface.

An atomic that is not performed (illegal, ECC, memory error) changes no byte of memory.

Line lock and hazards
---------------------

**Lock.** An atomic that hits, at T3, with no other hazard, takes a lock entry for its line
({line, set, hit way}). While the line is locked, every lookup of it (read, write,
exclusive, atomic, prefetch, maintenance step by line, scrub) finds it locked at T3:
demand lookups replay, prefetches and scrubs are dropped (the atomic's own write rewrites
every word of the line). Other lines, in the same set too, flow. The locked way is excluded
from victim selection at T4, so the line cannot be evicted before its write. The lock is
held from the atomic's T3 until its write is staged for the data array (cycle A3 below);
the RAM write follows in the next cycle, in which no T4 reads the data RAMs (the write slot),
so a pass that finds the line unlocked at T3 reads it at T4 after the write. The lock is
released early when the atomic turns into a replay at T4 or is not performed at D2.

**Decision (waiting for a lock).** A demand lookup whose line is locked at T3 replays with
``WAIT_LOCK`` and the identifier of the lock it met, ``lk_hit_id``, also when it meets a
same-set hazard or a refetch's set lock in the same pass (the atomic's own same-set hazard,
T4 to D2, ends before its lock, and whatever the re-entry meets it checks again); a lookup
of an unlocked line waits for the refetch on a refetch's set or line lock (``WAIT_REFETCH``,
:doc:`bank`, Replay queue) and retries at once on a same-set hazard alone. The identifier
is {0, lock entry} for a lock entry, {1, fetch table entry} for a line fetched for an atomic
that has not executed yet (a line that is in both names the lock entry, which is released later). The replay entry
becomes ready when that lock is released (``lock_rel_id``, in the cycle of its write at T4
or one cycle before, since T3 saw the lock held one cycle before the write) or when the lock
is not held (``lock_held_id``); it does not re-enter T1 before. A lock entry is released at
most six cycles after it was set, a fetch table entry when its atomic's write data buffer
entry is freed (D2 of the atomic's final pass), so no wait is unbounded and none depends on
the waiting request. The replay queue holds one wait identifier per entry (no search): the
release pulses are a vector by identifier, and each entry compares its own identifier.
Per-line order is unchanged: a later request to the line joins behind the waiting entry
(``WAIT_ENTRY``) at its T4 and leaves the queue after it. A maintenance step by line still
retries at once (it is held by the step unit, not by the replay queue). No atomic finds the
lock entries taken at T3: T1 admits an atomic only when it will find one (Decision (atomic
admission at T1) below).

**Decision (atomic admission at T1).** ``lk_free`` (a lock entry free and no lock set in the
two previous cycles) is known at T1, two cycles ahead: a lock can be set in those two cycles
only by an atomic now in T2 or T3, and a held entry frees at a fixed stage (the end of its
A3, or earlier when its atomic replays at T4 or is not performed at D2). So T1 takes an
atomic (a replay, a refetch or a new request) only when no atomic lookup is in T2 or T3 and
``lk_free_t1`` is high: a lock entry is free, or its atomic is in A2 or A3 (free from the
cycle after next). Otherwise the atomic waits where it is for this cycle: the replay queue
offers nothing when its oldest ready entry is an atomic (``atomic_ok`` low; it keeps its
place by age), a refetched atomic stays in the scrub queue, a new atomic at the head of the
input queue stays there (and T1 takes no prefetch behind it); T1 takes the next source by
priority. A replayed atomic, ahead of new requests, takes the first slot that admits an
atomic, so a younger atomic cannot take the entry before it. An atomic therefore never
replays for lack of a lock entry (``gib_tag_hazard`` keeps the retry as a guard; the bound
checker ``gib_atomic_wait_chk`` fails if it is ever taken), and no atomic waits while younger
ones take the lock in its place. The rule looks only at the T2 and T3 registers and at unit
flops: no T3 decision feeds T1.

**Decision (lock entries).** ``gib_atomic_lock`` has ``LOCK_ENTRIES`` entries per bank
(parameter of ``gib_atomic_unit``, default 2, range 1 to 4); no line is ever locked twice.
One entry is held for six cycles (T4 to A3), so one entry alone allows one atomic every
seven cycles, which is below the throughput floor; two entries allow one every four cycles
(Throughput below).

**Atomic on a miss.** The atomic allocates an MSHR like a write miss (write-allocate,
demand, MRU insertion, victim chosen and a dirty victim moved to the victim buffer), but
with no target and no bytes merged, and goes into the replay queue waiting for that MSHR
(``WAIT_MSHR``). The unit records the pair {write data buffer entry, MSHR} in its atomic
fetch table. When the fill is installed (the fill's T4), the table entry becomes ready
with the installed way: from then until the atomic executes, the line is locked for every
request except that atomic, and the way is not a victim (so a stream of misses to the set
cannot evict the line before the atomic replays). The atomic re-enters after the MSHR's
release, hits, and executes as above; its read at T4 comes after the fill's D3 write. If
the fill carries a memory error, the entry becomes failed and the atomic, on re-entry, is
answered with SLVERR (previous section). An MSHR allocated by an atomic takes no secondary
target; requests to the line that arrive meanwhile wait behind the atomic in the replay
queue (per-line order), so the atomic is the first to use the fetched line.

**Atomic fetch table.** One entry per write data buffer entry (``CFG.wdb_entries``),
indexed by the atomic's ``wdb_idx``, which it keeps from bank entry until it is answered:
state idle, fetching (MSHR, line, set), ready (installed way) or failed. Fetching is
entered at the allocation's T4, ready or failed at the fill's T4 (release of that MSHR,
installed or not), idle when the write data buffer entry is freed (D2 of the atomic's final
pass). A ready entry locks its line for every other request and keeps its way out of
victim selection.

**Behind a pending fill.** An atomic whose line has a pending MSHR (allocated by another
request) does not merge: it replays until that MSHR is released (``WAIT_MSHR``) and then
hits (or misses again and allocates).

**Behind a victim.** An atomic whose line is in the victim buffer replays until the
victim entry's write response (``WAIT_VB``), then misses and fetches the line from memory,
which then holds the written-back data.

Pipeline and timing
-------------------

Cycle *c* is the atomic's T3 (hit, lock taken). The pipeline never stalls, so every later
step is at a fixed offset.

.. list-table::
   :header-rows: 1
   :widths: 10 10 80

   * - Cycle
     - Stage
     - Work
   * - *c*
     - T3
     - Hit, hazards, lock entry free, response buffer room; ``ACT_ATOMIC``; lock set (at
       the clock edge).
   * - *c* + 1
     - T4
     - Dirty bit and PLRU written (tag write bubble: T1 takes nothing in *c* + 1); data RAM
       read of the hit way; monitor disarm of the line; a replay here releases the lock.
   * - *c* + 2
     - D1
     - Syndromes; write data buffer read.
   * - *c* + 3
     - D2
     - Corrected line and ECC outcome. The bank pushes the read return (original line)
       and the write done; frees the write data buffer entry. The unit captures the line
       and the operand half (ALU line and operand registers), or releases the lock if not
       performed.
   * - *c* + 4
     - A1
     - Lane select, byte order, low 32 bits of the add or subtract (carries registered).
       The unit holds T1 in this cycle (the write slot): T1 takes nothing, or, for an
       AtomicCompare, its dirty step (``dw_valid``, ``dw_line``: a tag read of the set).
   * - *c* + 5
     - A2
     - High 32 bits, comparison and selection, byte order back; compare and swap on the
       half line; placement into the line (written back into the ALU line register).
   * - *c* + 6
     - A3
     - New line valid from the ALU line register; the bank passes it to the data array's write
       staging (whole line, re-encoded); the D2 slot is empty (the bubble of *c* + 1). Lock
       released at the end of the cycle. The dirty step is in T3: ``dw_dirty`` (the compare
       matched) gives it the action ``ACT_AT_DIRTY`` with ``blk`` and ``sset``, else it is
       dropped.
   * - *c* + 7
     - W
     - Data RAM write (the data array's D3 register); T4 holds no data RAM read (T1 idle in
       *c* + 4, or the dirty step, which reads and writes tags only). The dirty step's T4
       sets the dirty bit of the line's way (and counts the line dirty if it was clean);
       T1 is idle in this cycle when it does (tag write bubble).

**Decision (write done at D2).** The read return and the write done of an atomic are pushed
at its D2 (*c* + 3), from the bank's hit response buffers whose room T3 reserved, before
the RAM write at *c* + 7. No observer can tell: from *c* to *c* + 6 every lookup of the
line replays, and none reads the data RAM before *c* + 8.

**Decision (dirty step of an AtomicCompare).** The dirty step is a T1 pass of source
``SRC_ATDIRTY`` that the unit offers in the compare's write slot (*c* + 4) with the atomic's
line; T1 takes it whenever offered (the slot is otherwise idle, and T4 is empty in that cycle
since T1 was idle in *c* + 1), it needs no replay entry and never replays. It reads the set's
tags at T1 and, at T3 (*c* + 6, A3), finds the line in its way (the line is locked and kept
out of victim selection until then) and reads ``dw_dirty``. Matched: at T4 (*c* + 7) it
writes the way's entry with the dirty bit set (tag, prefetched bit and latency kept); its tag
write takes the other ways of the set as written by the passes since its T1 read (the two
forwarding registers of the tag pipeline, as for a fill), and it carries ``blk`` and ``sset``
through D2, so every younger pass to the set that read the tags before the write replays.
Between the end of the lock (*c* + 6) and the tag write no lookup of the set can use the
line: a T3 in *c* + 7 to *c* + 9 sees the step's ``sset``, and none is in T3 in *c* + 6 (the
step itself). Failed: the step is dropped at T3 and writes nothing.

**Decision (atomics three cycles apart).** ``lk_free`` is low in the two cycles after a lock
was set, so two atomics reach T3 at least three cycles apart. The ALU then holds one
atomic's line in a single 512-bit register from its D2 to its A3: captured at D2, read by A1
and A2, overwritten with the new line at the end of A2 and read by the data array staging at
A3 (no second copy of the line).

**Throughput (by construction).** Back-to-back atomics to different lines of one bank
execute at one every four cycles, 0.25 atomics a cycle per bank, which is the floor of the
specification and the most the schedule permits. The figure follows from the fixed
schedule, cycle by cycle. An atomic whose T1 is in cycle *t* uses the T1 slots *t* (its
pass), *t* + 3 (its tag write bubble: T1 is blocked while it is in T4) and *t* + 6 (the
write slot: ``t1_hold`` at A1); it takes a lock entry at its T3 (*t* + 2) and holds it to the
end of its A3 (*t* + 8), the entry being free again from *t* + 9; and ``lk_free`` is low in the two
cycles after a lock was set (*t* + 3 and *t* + 4), so the next atomic's T3 is at *t* + 5 at
the earliest. Its T1 cannot be *t* + 3 (the bubble), so the next atomic's T1 is *t* + 4, and
in the steady state the slots repeat with period four:

.. list-table:: Steady state, atomic A at T1 in cycle *t*, B in *t* + 4, C in *t* + 8
   :header-rows: 1
   :widths: 12 30 58

   * - Cycle
     - T1
     - Locks and stages
   * - *t*
     - A
     - the atomic of *t* - 4 (Z) in T3 two cycles before holds entry 1
   * - *t* + 1
     - free for any other pass (not an atomic: A in T2)
     - Z in A1 next cycle
   * - *t* + 2
     - idle (``t1_hold`` of Z, its A1)
     - A in T3: ``lk_free`` (Z's lock set in *t* - 2), takes entry 0
   * - *t* + 3
     - idle (A's tag write bubble)
     - A in T4; ``lk_free`` low in *t* + 3 and *t* + 4
   * - *t* + 4
     - B
     - Z's A3 (entry 1 released at the end of the cycle)
   * - *t* + 5
     - free
     - A in D2 (read return and write done pushed)
   * - *t* + 6
     - idle (``t1_hold`` of A)
     - B in T3: takes entry 1 (free since *t* + 5)
   * - *t* + 7
     - idle (B's bubble)
     - A in A2
   * - *t* + 8
     - C
     - A's A3: entry 0 released at the end of the cycle; C's T3 in *t* + 10 takes it

So of every four T1 slots one carries an atomic, two are the atomics' bubble and write
slot (which carries an AtomicCompare's dirty step), and one (*t* + 1 modulo 4) is left for
other passes; the tag write bubble of a matching compare's dirty step (*t* + 9) falls in that
free slot, so compares run at the same rate. With ``LOCK_ENTRIES`` = 1 the
single entry is free again only at *t* + 9, so the period is seven (T1 slots *t*, *t* + 3,
*t* + 6 of every seven): one atomic per seven cycles, below the floor. No schedule of a
period below four fits the two idle slots and the lock spacing. With the T1 admission of
atomics the figure stays one atomic every four cycles, 0.25 a cycle per bank, and no atomic
replays for a lock entry: ``top_perf_atomic`` measures 0.2500 atomics per backlog cycle in
both configurations (main: 1,440 atomics from six ports, 1,440 T3 passes; smallest: 1,000
atomics from two ports, 1,000 T3 passes), where the schedule before it needed two T3 passes
per atomic and left one atomic waiting.

Conditions of the figure (all hold in the shipped configurations under the stated traffic):

- ``LOCK_ENTRIES`` = 2 (the default with which ``gib_bank`` instantiates the unit);
- every atomic hits a line that is not locked: a different line from the atomics in
  flight (an atomic to a locked line waits for the lock, `Line lock and hazards`_), no
  pending MSHR or victim buffer entry of the line, and no fetch table entry of another
  atomic on it; lines in one set are allowed (the same-set hazard of an atomic ends with
  its D2, before the next atomic's T3);
- a new or replayed atomic is ready for T1 in every fourth slot: fills, eligible replays
  and scrubs that take T1 first, or a maintenance step, use the free slot when it is free
  and otherwise delay the next atomic by one slot of four. No atomic enters T1 in the free
  slot (*t* + 1): atomic A is then in T2, so T1 does not admit an atomic (Decision (atomic
  admission at T1)) and takes another source or nothing. The next atomic enters at *t* + 4,
  when T2 and T3 hold the idle slots *t* + 3 and *t* + 2 and Z's entry is free at its T3
  (Z in A3). A replayed atomic is taken before a new one in that slot, so under an unbroken
  stream of atomics every atomic is performed in arrival order at its T1 (no starvation), at
  the same rate of one every four cycles;
- response room: one write done per atomic in the hit write buffer, and for AtomicLoad,
  AtomicSwap and AtomicCompare one line in the hit read buffer (drained at one line per two
  cycles) and the scrub queue reserve; the response crossbar and the ports take the
  responses (no lasting backpressure);
- one write data buffer entry per atomic from bank entry to its D2 (at least six cycles; main
  16 entries, smallest 4) and its write data credit in the request crossbar;
- the ports and the request crossbar deliver one atomic flit to the bank every four cycles:
  each atomic needs an AXI ID not in use on either channel of its port (:doc:`ordering`,
  atomics use their ID on both channels), so a port keeps several atomics outstanding only
  with several IDs; several ports may feed one bank.

**Timing.** A 64-bit add or magnitude compare takes two stages (A1 low 32 bits with the
carry registered, A2 high 32 bits). Each stage has at most one 32-bit carry chain plus a
few levels of multiplexers; the A3 staging path (whole-line encode) is the bank's own D2
write staging path.

ALU
---

``gib_atomic_alu`` takes, in the atomic's D2 cycle (``in_valid``), ``atop``, ``size``,
``byte_first``, the corrected line and the write data line, and gives the new line three
cycles later (``out_valid``, A3). ``in_valid`` comes at least three cycles apart.
Registers: the line register (captured at D2, the new line from the end of A2, read at A3),
the half line of the write data that holds the container and the control fields (captured
at D2), and the A2 register (the lane operands and the low half of the sum).

- **Arithmetic lane** (Store and Load): the 64-bit word ``W`` = ``f[5:3]`` of the line
  (``a``) and of the write data (``b``). Big-endian ADD, SMAX, SMIN, UMAX, UMIN first
  reverse the bytes inside each aligned ``O``-byte segment of the word (byte *k* to *k*
  XOR (``O`` - 1)), so that every segment is little-endian; the target is the segment at
  ``f[2:0]``. The adder is segmented: the carry into a byte that starts a segment is the
  segment's carry-in (0 for ADD, 1 for the subtract ``a + NOT b + 1`` of a comparison). For
  SMAX and SMIN the top bit of each segment is inverted in both inputs of the subtract
  (a signed compare as an unsigned one). ``a`` >= ``b`` is the carry out of the target
  segment's top byte ``f[2:0]`` OR (``O`` - 1). A1 adds bytes 0 to 3 and registers their
  sums and carries; A2 adds bytes 4 to 7. The result (sum, bitwise result, or ``a`` or
  ``b`` by the comparison) is reversed back by the same permutation.
- **Compare and swap** (the 32-byte half ``f[5]`` of the line and of the write data): in A2,
  the byte equality of line and compare value over the target bytes and the swap value
  moved from bytes ``k XOR I`` to bytes *k*; AtomicSwap takes the write data bytes as they
  are.
- **Placement:** the new line is the A1 line with the target bytes ``T`` replaced.

Exclusive monitor
-----------------

``gib_excl_monitor`` holds ``CFG.excl_entries`` entries (main 8, smallest 2), each
{valid, port, AXI ID, line (the 64-byte granule), ``byte_first``, ``byte_last``, ``size``
(the last three only with ``EXCL_MATCH_ACCESS``)},
in flops, reset invalid. At most one entry per {port, AXI ID} (checker). The bank's own
updates are made at T4 from the pass's final action, the clear by another bank's arm in the
cycle after that bank's T4 (below); lookups are at T3.

- **Exclusive read** (``OP_EXCL_READ``), at T4 of the pass that reads the line (hit read,
  merge into a pending MSHR, or miss allocation): arms {port, ID} with the line and the
  access: the entry of that {port, ID} is rewritten; else the lowest free entry is taken;
  else the oldest entry (the one armed longest ago) is replaced and its reservation lost.
  Every 128-bit response of the read return is EXOKAY, except those with an error (SLVERR
  or DECERR as for a read).
  **Decision (arming at T4, whatever the data outcome):** arming is ordered with the read in
  the pipeline, so a write that follows the read always disarms after it; an error found
  later in the data does not disarm (no other write has come between; the master sees the
  error on R).
- **Exclusive write** (``OP_EXCL_WRITE``), at T3: armed when the entry of {port, ID} is
  valid and holds the write's line. With the parameter ``EXCL_MATCH_ACCESS`` = 1 (the
  unit's default) the entry must also equal {``byte_first``, ``byte_last``, ``size``} of the
  write (same address, size and length as the exclusive read).
  **Decision (line granule at the bank):** ``gib_bank`` sets ``EXCL_MATCH_ACCESS`` = 0, so
  the monitor keeps no access fields and an armed {port, ID} succeeds with an exclusive write
  anywhere in the line: the architecture of record gives the monitor a 64-byte granule, and
  :ref:`atomic-flits` checks "an armed entry of (port, axi_id) with line_addr". The AXI
  rule that the exclusive write repeats the read's address, size and length (AMBA AXI
  Protocol Specification, section A7.2, Exclusive access restrictions) binds the manager;
  the specification does not require a subordinate to fail a write that breaks it.
  Armed: the pass performs it as an ordinary write (hit
  write, merge, allocation or full-line write, with every hazard of a write) in the same
  pass, write done EXOKAY; at T4 every entry of the line is disarmed, its own included. Not
  armed: ``ACT_RESP``, write done OKAY, no byte written, monitor unchanged. A pass that
  replays checks again when it re-enters.
- **Disarm:** at T4 of a pass that performs a write to the line (``OP_WRITE`` hit write,
  merge, allocation or full-line write; an atomic with ``ACT_ATOMIC``, whether or not its
  compare matches or its data turns out uncorrectable), every entry of the line whose
  {port, ID} differs from the writer's is disarmed. An update pass of the snoop filter that
  writes an L1's dirty data into the line (:doc:`snoop`) disarms every entry of the line: the
  data holds a store made since the line's last snoop. A maintenance invalidate (which may
  discard data) disarms every entry of the line: at T4 of each step pass with the operation
  ``MOP_INVALIDATE`` (by address range, by set and way, whole cache), every way that the
  pass makes invalid gives its line (``mx_inv_en``, ``mx_inv_line``; the line rebuilt from
  the way's stored tag, the pass's set and the bank, so a pass by set and way or a sweep
  disarms the lines it invalidates, not the address of its request), and every entry of
  those lines is disarmed. A pass that invalidates nothing (a miss, a way left out for
  lockdown or for a pending fill, a retried pass) disarms nothing; a way revisited after
  its fill disarms when the revisit invalidates it. A tag parity error that invalidates a
  way (a lookup or scrub pass that finds the way's tag entry with bad parity, :doc:`errors`)
  may discard a dirty line whose address is lost with its tag: at T4 of that pass every
  entry of the bank whose line is in the pass's set is disarmed (``mx_pset_en``,
  ``mx_pset``), entries of the set's other lines included (their exclusive writes then fail,
  which the AXI specification allows); an exclusive write whose own lookup meets the error
  fails (OKAY, nothing written), since its line may be the lost one. An exclusive read in
  that pass arms after the disarm (it reads the line as it is after the error). Evictions,
  cleans, clean-invalidates
  (the way shutdown's and a fetch and lock's included: they write dirty data back and
  discard none), reads, failed exclusive writes and atomics not performed at T3 do not
  disarm.
  **Decision (own writes):** a plain write or atomic from the same {port, ID} leaves that
  pair's entry armed (it is not a write "from another master").
- **One reservation per {port, ID} in the whole cache** (AMBA AXI Protocol Specification,
  section A7.2: the monitor monitors one address for each transaction ID): an arm in cycle
  *c* is registered into the monitor's arm event (``mx_xa_*``, the bank's
  ``gib_excl_arm_if``), valid in cycle *c* + 1 with {port, ID}; every other bank's monitor
  takes it (``mx_xc_*``) and clears its entry of that {port, ID} at the edge that ends
  cycle *c* + 1. It keeps the entry only if its own arm is the later one: it arms the same
  pair in cycle *c* + 1 (the arm rewrites the entry in that cycle), or it armed the pair in
  cycle *c* too and its bank index is higher (its own arm event is then valid in *c* + 1
  with the same pair). So after two arms of one pair in different banks exactly one entry
  remains, the one of the later T4 (of two in one cycle, the higher bank's), and an
  exclusive write to the older address fails: OKAY, nothing written. A local disarm, a
  maintenance invalidate, a tag parity error's set and the clears of several banks may meet
  in one cycle (one mask);
  an arm in that cycle sets its entry after them. The power controller opens the clock
  gate of every other bank in cycle *c* + 1 (a direct wake cause), so a gated bank takes
  the clear too.
- **Wider than a line:** the port never sends an exclusive that spans lines as an
  exclusive (:ref:`atomic-flits`); such exclusives fail with OKAY at the port.

Ordering argument: a disarming pass at T4 always sets the same-set hazard (``sset``), so a
younger exclusive write to the line in T3 replays and looks the monitor up again after the
disarm; a maintenance pass that invalidates ways writes their tags at T4 and so sets
``sset`` too, and so does a pass whose tag parity error invalidates ways. A younger exclusive write of the same {port, ID} that reaches T3 before the
arming exclusive read's T4 (only if the master issues the write before the read's response)
finds the entry not armed and fails, which the AXI specification allows.

Ordering of the cross-bank clear: with the arm at T4 in cycle *c*, every T3 lookup in every
other bank from cycle *c* + 2 on sees the clear. A request that a port accepts (AR or AW
handshake) after cycle *c* passes at least a port output register and the crossbar's
output register before T1, then T1 and T2, so it reaches T3 in cycle *c* + 5 at the
earliest: every such request, and so every exclusive write issued after the exclusive
read's response (which leaves the bank after its T4), is checked after the reservation
moved. A request accepted in or before cycle *c* is concurrent with the exclusive read (AXI
orders no read against a write of the same ID, nor reads of one ID to different banks in
the pipelines): an exclusive write among them may be checked before or after the move, and
of two exclusive reads of one pair in flight to different banks the later T4 holds the
reservation.

Ports of ``gib_atomic_unit``
----------------------------

``gib_atomic_unit #(CONFIG, CFG, int unsigned LOCK_ENTRIES = 2, bit EXCL_MATCH_ACCESS = 1,
int unsigned BANK_INDEX = 0)``; ``clk``, ``rst_n``. ``BANK_INDEX`` is the index of the bank
that holds the unit (the cross-bank tie-break).
``SetW`` = ``cfg_set_w(CFG)``, ``Ways`` = ``CFG.num_ways``. Inputs in the cycle named.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Port
     - Meaning
   * - ``chk_req`` (``line_req_t``), out ``chk_legal``
     - T3, combinational: legality of an atomic header (`Legal forms`_).
   * - ``lk_line``, ``lk_wdb_idx``, ``lk_is_atomic``; out ``lk_hit``, ``lk_free``,
       ``fa_failed``, ``fa_ready``
     - T3 hazard check, combinational from flops: ``lk_hit`` the line is locked: by a lock
       entry, or ready in the fetch table for an atomic other than this one (the entry of
       ``lk_wdb_idx`` when ``lk_is_atomic`` does not count); ``lk_free`` a lock entry is
       free and no lock was set in the two previous cycles; ``fa_failed`` the fetch of this
       atomic (``lk_is_atomic``, ``lk_wdb_idx``) failed; ``fa_ready`` its line was fetched
       for it (the bank counts that flit once, as the miss of its allocation, and gives no
       hit pulse or hit event on its re-entry).
   * - out ``lk_free_t1``
     - T1, from flops: a lock entry will be free two cycles from now if no lock is set
       meanwhile (free now, or its atomic in A2 or A3): T1 admits an atomic with it when no
       atomic lookup is in T2 or T3 (Decision (atomic admission at T1)).
   * - ``lk_set_en``, ``lk_set`` (``SetW``), ``lk_way_oh`` (``Ways``)
     - T3: the pass takes ``ACT_ATOMIC`` (requires ``lk_free`` and not ``lk_hit``); the
       lock is set at the clock edge with ``lk_line``.
   * - ``vx_set`` (``SetW``); out ``vx_ways`` (``Ways``)
     - T4, combinational: ways of the set that are locked or ready in the fetch table;
       OR them into the ways reserved for victim selection.
   * - ``t4_cancel``
     - T4: the pass that set the lock in the previous cycle is not ``ACT_ATOMIC`` at T4
       (turned into a replay): the lock entry is released.
   * - ``fa_alloc_en``, ``fa_wdb_idx``, ``fa_mshr``, ``fa_line``
     - T4: an atomic's final action is an MSHR allocation (MSHR ``fa_mshr``).
   * - ``fr_en``, ``fr_mshr``, ``fr_err``, ``fr_way_oh``
     - T4 of a fill: MSHR ``fr_mshr`` is released; ``fr_err`` the fill is not installed
       (memory error); ``fr_way_oh`` the installed way.
   * - ``wdb_free_en``, ``wdb_free_idx``
     - D2: a write data buffer entry is freed (clears its fetch table entry).
   * - ``ex_valid``, ``ex_exec``, ``ex_req`` (``line_req_t``), ``ex_line`` (512),
       ``ex_wdata`` (``line_wdata_t``)
     - D2 of the pass that set the lock three cycles before: ``ex_exec`` 1: perform (no
       uncorrectable word, not a refetch), with the corrected line ``ex_line`` and the
       write data buffer output ``ex_wdata``; 0: not performed, lock released. The set and
       way of the write are those given with the lock at T3.
   * - out ``t1_hold``
     - T1 takes nothing in this cycle (the atomic write slot, A1), except the dirty step.
   * - out ``dw_valid``, ``dw_line``
     - A1, with ``t1_hold``: the executing atomic is an AtomicCompare; T1 takes its dirty
       step (source ``SRC_ATDIRTY``) with line ``dw_line``.
   * - out ``dw_dirty``
     - A3 (the dirty step's T3), from registers: the compare matched; the step sets the
       line's dirty bit at its T4.
   * - out ``wr_en``, ``wr_set``, ``wr_way_oh``, ``wr_data`` (512)
     - A3, from registers: stage a whole-line write into the data array (``st_merge`` 0);
       the bank's own ``st_en`` is low in this cycle.
   * - out ``lock_release``
     - A lock entry is released this cycle.
   * - out ``lk_hit_id`` (``WDB_IDX_W`` + 1)
     - T3, with ``lk_hit``: the lock met, {0, lock entry} or {1, fetch table entry}.
   * - out ``lock_rel_id``, ``lock_held_id`` (2 x ``MAX_WDB`` each)
     - By lock identifier (bits 0 to ``LOCK_ENTRIES`` - 1 the lock entries, bits ``MAX_WDB``
       upwards the fetch table entries): released in this cycle (a lock entry freed, a ready
       fetch table entry going idle); held now. The replay queue wakes ``WAIT_LOCK``
       entries from them.
   * - ``mx_lu_port``, ``mx_lu_id``, ``mx_lu_line``, ``mx_lu_first``, ``mx_lu_last``,
       ``mx_lu_size``; out ``mx_armed``
     - T3, combinational: the access of an exclusive write; ``mx_armed``.
   * - ``mx_arm_en``, ``mx_dis_en``, ``mx_keep_own``, ``mx_port``, ``mx_id``, ``mx_line``,
       ``mx_first``, ``mx_last``, ``mx_size``
     - T4: arm {``mx_port``, ``mx_id``} with the access; or disarm every entry of
       ``mx_line`` (except that of {``mx_port``, ``mx_id``} when ``mx_keep_own``). At most
       one of arm, disarm and invalidate a cycle.
   * - ``mx_inv_en`` (``Ways``), ``mx_inv_line`` (``Ways`` x 34)
     - T4 of a maintenance invalidate: every entry of each line ``mx_inv_line[w]`` with
       ``mx_inv_en[w]`` (the ways the pass makes invalid) is disarmed.
   * - ``mx_pset_en``, ``mx_pset`` (``SET_IDX_W``)
     - T4 of a pass whose tag parity error invalidates ways of set ``mx_pset`` (from the T4
       registers): every entry whose line is in that set is disarmed. It may come with an
       arm or a disarm (one mask; an arm sets its entry after it), never with an
       invalidate.
   * - out ``mx_xa_valid``, ``mx_xa_port``, ``mx_xa_id``
     - From a register: the monitor armed {``mx_xa_port``, ``mx_xa_id``} in the previous
       cycle (the bank's ``excl_arm_o``).
   * - ``mx_xc_valid``, ``mx_xc_port``, ``mx_xc_id`` (one per bank, ``CFG.num_banks``)
     - Every bank's arm event (this bank's own element, ``BANK_INDEX``, is ignored): the
       entry of each pair is cleared at the clock edge, unless this monitor arms the pair
       now, or armed it in the previous cycle and ``BANK_INDEX`` is higher than the
       sender's.
   * - out ``busy``
     - A lock entry, a fetch table entry or an ALU stage is in use (bank ``idle``).

Integration with the bank
-------------------------

Stage by stage, what the bank drives and reads (``gib_tag_hazard`` at T3, ``gib_tag_exec``
at T4, ``gib_bank_post`` at D1 and D2, ``gib_data_array`` staging, ``gib_tag_select`` at T1):

1. **T1** (``gib_tag_select``): ``t1_block`` also when ``t1_hold`` is high; the dirty step
   of an AtomicCompare (``dw_valid``) is taken in that cycle. An atomic enters only with
   ``lk_free_t1`` and no atomic lookup in T2 or T3 (Decision (atomic admission at T1)).
2. **T3** (``gib_tag_hazard``), for ``OP_ATOMIC``, in this order:

   a. ``lk_hit``: replay (``WAIT_LOCK`` on ``lk_hit_id``), whether or not ``sset`` or the
      refetch lock is also met; else the refetch lock: replay (``WAIT_REFETCH``); else
      ``sset``: replay (``WAIT_NONE``);
   b. not ``chk_legal``: ``ACT_RESP`` with SLVERR (needs ``hw`` room, and ``hr`` room if it
      returns data), as today;
   c. ``fa_failed``: ``ACT_RESP`` with SLVERR, same room;
   d. ``vc_hit``: replay ``WAIT_VB``;
   e. hit: if ``lk_free`` and room (``hw``; ``hr`` and the scrub queue, ``rf``, when it
      returns data; ``rf`` always, since it may leave a refetch or a poison rewrite):
      ``ACT_ATOMIC`` with ``blk``, ``sset``, ``hw``, ``hr`` (returns data), ``rf``;
      ``lk_set_en``; else replay (``WAIT_RSP`` for room; ``WAIT_NONE`` for the lock entry,
      a guard never taken, since T1 admits an atomic only when it will find one);
   f. ``mc_hit``: replay ``WAIT_MSHR`` on ``mc_idx`` (never ``ACT_MERGE``);
   g. miss: ``ACT_ALLOC`` (atomic fetch).

   For every lookup: ``lk_hit`` is a lock hazard (replay; prefetch
   dropped), and a scrub of a line with ``lk_hit`` is dropped. For ``OP_EXCL_WRITE``:
   not ``mx_armed``, or a tag parity error in its own lookup, gives ``ACT_RESP`` OKAY
   (after the ``sset`` and lock checks); armed, it follows the write decisions with a flag
   that makes its write done EXOKAY.
3. **T4** (``gib_tag_exec``): ``vx_set`` = T4 set, ``vx_ways`` ORed into ``resv_ways``;
   ``t4_cancel`` when the T4 pass has ``act`` ``ACT_ATOMIC`` from T3 but replays;
   ``ACT_ATOMIC``: dirty bit (not for AtomicCompare: its dirty step), PLRU MRU, data RAM
   read of the hit way, like a write hit;
   an atomic ``ACT_ALLOC``: allocation as for a write miss, MSHR marked "no secondaries",
   no slot write, replay entry written with ``WAIT_MSHR`` on the new MSHR, ``fa_alloc_en``;
   a fill's T4: ``fr_*``; the monitor updates ``mx_arm_en`` / ``mx_dis_en`` from the
   final action, ``mx_inv_en`` / ``mx_inv_line`` from a maintenance invalidate pass and
   ``mx_pset_en`` / ``mx_pset`` from a tag parity error (previous section).
4. **D1** (``gib_bank_post``): the write data buffer read for ``ACT_ATOMIC`` (extend
   ``op_uses_wdata``).
5. **D2** (``gib_bank_post``): ``ex_valid`` for ``ACT_ATOMIC``; ``ex_exec`` = no
   uncorrectable word in the line; refetch also for ``ACT_ATOMIC`` with an uncorrectable
   word in a clean line (as a partial write: the refetch invalidates the way); poison rewrite for
   ``ACT_ATOMIC`` in a dirty line; ``hr_push`` (original line ``da_data``, all SLVERR if not
   performed) and ``hw_push`` (OKAY, SLVERR if not performed) unless refetched; write data
   buffer entry freed (``wdb_free_*`` also to the unit). ``ex_line`` = ``da_data``,
   ``ex_wdata`` = ``wdb_data``. No D3 write is staged at D2 for ``ACT_ATOMIC`` (``st``
   low): the unit stages it at A3.
6. **A3** (``gib_data_array`` staging): when ``wr_en``: ``st_en`` 1, ``st_way_oh`` =
   ``wr_way_oh``, ``st_set`` = ``wr_set``, ``st_merge`` 0, ``st_data`` = ``wr_data``.
7. **Exclusive read responses:** hit: EXOKAY in place of OKAY at D2; miss: the MSHR target
   needs an "exclusive" bit so that the fill drain answers EXOKAY (and a write target of an
   armed exclusive write answers EXOKAY).
8. **Idle:** ``pwr.idle`` also requires ``busy`` low.
9. **Maintenance** (when built): a step by line treats ``lk_hit`` as a lock (replays); a
   step by set and way, a sweep or a way shutdown skips or replays on a way in
   ``vx_ways`` of its set; a maintenance invalidate disarms the monitor for every line it
   makes invalid (``mx_inv_*``). A tag parity error disarms every line of its set
   (``mx_pset_*``).
10. **Other banks:** ``mx_xa_*`` drive the bank's ``excl_arm_o``; ``mx_xc_*`` are every
    bank's ``excl_arm_i`` (:doc:`interfaces`, Exclusive monitor arm).

Changes needed outside ``rtl/atomic/``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- ``gib_bank_pkg``: an action ``ACT_ATOMIC`` (``act_e`` has room); a wait condition
  ``WAIT_LOCK`` (``wait_e`` widened from 3 to 4 bits); an "exclusive" bit in
  ``mshr_tgt_t``; an "EXOKAY" flag in ``op_t``.
- The bank files named in the list above; ``gib_mshr_file``: an MSHR that accepts no
  secondary target.
- :ref:`atomic-flits` (interfaces chapter): monitor replacement is oldest first, not round
  robin; disarm by writes of other {port, ID} (own writes keep the entry);
  clean-invalidate does not disarm.

Checkers
--------

``dv/assert/atomic/``, each bound to its module:

- ``gib_atomic_lock_chk``: no line locked in two entries (so at most ``LOCK_ENTRIES``
  lines); a set only with a free entry and not on a locked line; every entry released
  after at most six cycles held; release only of a held entry.
- ``gib_excl_monitor_chk``: no two valid entries with the same {port, ID}; lookup match
  one-hot or zero; one of arm, disarm and invalidate a cycle, and no invalidate with a tag
  parity error's set; an arm leaves exactly one entry of its {port, ID}, holding the
  access; a disarm leaves no entry of the line but the kept own one; an invalidate leaves
  no entry of an invalidated line; a tag parity error leaves no entry of a line of its set
  but one armed in that cycle; the arm event is
  valid exactly in the cycle after an arm, with its pair; another bank's arm event leaves
  no entry of its pair, unless this monitor armed the pair in that cycle, or in the cycle
  before with a higher bank index (the history kept by the checker from the arms
  themselves).
- ``gib_atomic_rsp_chk`` (bound to ``gib_bank``): every atomic flit that returns data gets
  exactly one read return and one write done on its port and slots, an AtomicStore exactly
  one write done and no read return; a slot of an unanswered atomic is not reused; every
  response names a slot that a flit to this bank holds; each atomic response comes within
  ``MAX_WAIT`` (20,000) cycles of the flit.
- ``gib_atomic_wait_chk`` (bound to ``gib_bank``): every atomic lookup in T3 finds
  ``lk_free`` high (T1 admission); no atomic waits to start more than 64 x ``LOCK_ENTRIES``
  cycles while the bank starts more than ``CFG.wdb_entries`` other atomics. The wait of an
  atomic (known by its write data buffer entry) runs from its first T3 pass that finds the
  line and replays to the pass that starts or answers it; a pass that does not find the line
  (it waits for memory) ends it. The bank holds at most ``CFG.wdb_entries`` atomics, every
  one of which may legitimately go first (per-line order), so more than that within the
  bound means younger atomics took its place.
- ``gib_atomic_unit_chk``: a lock set only with ``lk_free`` and not ``lk_hit``;
  ``ex_valid`` exactly three cycles after ``lk_set_en`` (unless cancelled at T4); the ALU
  never started in two consecutive cycles; ``wr_en`` with the ALU result, with its lock
  entry held and two cycles after ``t1_hold``.

Integration as built
~~~~~~~~~~~~~~~~~~~~

``gib_bank`` instantiates the unit (its sources are listed in ``rtl/bank/gib_bank.f``) and
follows the plan above, with these decisions:

- **WAIT_LOCK.** A request that meets a lock replays with ``WAIT_LOCK`` on the lock's
  identifier and is woken by that lock's release (`Line lock and hazards`_, Decision
  (waiting for a lock)); ``wait_e`` has four bits. ``gib_bank`` connects ``lk_hit_id`` to
  ``gib_tag_hazard`` (through ``gib_tag_pipe``) and ``lock_rel_id`` and ``lock_held_id`` to
  ``gib_replay_queue``; ``lock_release`` is not used. A request waiting on a lock no longer
  re-enters T1 while the lock is held; in ``bank_atomic`` the line lock is met by few passes
  (:doc:`bank`, Replay queue, measured replays).
- **No EXOKAY flag in op_t.** An exclusive write reaches a write action only when armed
  (else ``ACT_RESP``), so D2 answers EXOKAY from the operation code and the action: an
  exclusive read hit on every granule without error, a performed exclusive write hit or
  full-line write. ``mshr_tgt_t`` has the bit ``excl``, set for the target of an exclusive
  read or exclusive write, and the fill response buffer answers it EXOKAY when the memory
  answered OKAY.
- **Exclusive write refetch.** An armed exclusive write that finds an uncorrectable word in
  a clean line at D2 comes back as a refetch; its first pass has already disarmed the line,
  so the refetch (source refetch) counts as armed: the set lock has kept every other request
  out of the set since its first pass.
- **Atomic fetch.** The atomic's allocation writes its replay entry in the same T4 (waiting
  for the new MSHR); the MSHR file marks the entry "no secondary" (``mc_room`` low) and gives
  it no target, so the fill answers nothing and the atomic answers on its executing pass.
- **Data array staging.** At A3 the bank stages the unit's line with ``st_merge`` 0 and
  every strobe set, so every word is re-encoded and any poison is cleared (the line has no
  uncorrectable word, or the atomic would not execute).
- **Events.** An executing atomic is a demand hit (hit pulse, prefetch hit events), except
  on the line fetched for it (``fa_ready``); its allocation is a demand miss.

Status
------

The unit is instantiated by ``gib_bank`` as described in `Integration as built`_; lint
(Verilator ``-Wall``, slang, Verible) is clean for ``gib_atomic_unit`` and ``gib_bank`` in
both configurations. The checkers of ``dv/assert/atomic/`` are compiled into the bank and
top testbenches (the unit's own testbench takes those of its modules).
