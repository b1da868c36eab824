Bank microarchitecture
======================

.. contents::
   :local:
   :depth: 2

This chapter describes one cache bank, ``gib_bank``, as built: its pipeline stages and
hazards, the replay queue, the pseudo-LRU, the tag and data arrays with their error
checking, the MSHR file, the victim buffer, the response buffers and the events. The
bank's interfaces are those of :doc:`interfaces`; the ordering rules it enforces are in
:doc:`ordering` and its error actions in :doc:`errors`. Every configuration has
``CFG.num_banks`` identical banks, each with its ``BANK_INDEX``.

Structure
---------

.. list-table:: Modules of one bank (``rtl/bank/gib_bank.f``)
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Function
   * - ``gib_bank``
     - Top of the bank: connects the submodules below, the power status (``idle``,
       ``init_busy``) and the maintenance interface.
   * - ``gib_bank_maint``
     - Maintenance step unit: takes the operation of ``maint_i``, issues its step passes
       into T1, waits for MSHRs and victim entries, keeps the re-issue queue, the revisit
       list and the way state (``shut_pend``, ``off``), answers ``done``.
   * - ``gib_bank_in``
     - Demand input queue and prefetch input queue (``CFG.bank_queue_depth`` each, fall
       through when empty, headers only) and the credit return to the request crossbar.
   * - ``gib_bank_wdb``
     - Write data buffer: data and strobes of writes and atomics (``CFG.wdb_entries``
       lines in a ``gib_ram_1r1w``), its free vector and the write data credit return.
   * - ``gib_tag_pipe``
     - Tag pipeline T1 to T4 with its stage registers; instantiates the tag array, the
       pseudo-LRU state and the four stage modules below.
   * - ``gib_tag_select``
     - T1: input selection by priority and the replay admission rule; tag read address.
   * - ``gib_tag_hazard``
     - T3: hit way, hazard checks and the action of the pass.
   * - ``gib_tag_exec``
     - T4: per-line order against the replay queue, victim selection, resource checks and
       execution (tag, PLRU, MSHR, victim buffer, replay queue and data RAM read).
   * - ``gib_tag_event``
     - T4: prefetch events, tag parity events and performance pulses of the pass.
   * - ``gib_tag_array``
     - One single-port tag RAM per way (``gib_ram_1p``) and the tag sweep after reset.
   * - ``gib_plru``
     - Tree pseudo-LRU state in a 1R1W RAM (read at T1, written at T4, updates in
       flight forwarded) and the partition-masked victim select.
   * - ``gib_snp_dir``
     - Snoop filter directory: holder bits, unique and parity per way in a 1R1W RAM (read
       at T1, written at T4, updates in flight forwarded as for the pseudo-LRU).
   * - ``gib_snp_unit``
     - Snoop and grant entries: line locks, snoop flits, responses and RACKs, line
       buffers of snoop data, timeout, update pass request, snoop events.
   * - ``gib_replay_queue``
     - Requests that met a hazard, each with its wait condition.
   * - ``gib_data_array``
     - One single-port data RAM of 576 bits per way, SECDED decode and correction,
       merge and encode of a write.
   * - ``gib_bank_post``
     - D1 and D2: buffer reads, ECC outcome, responses, victim line, slot writes, write
       staging, write data buffer release, scrub queue and refetch lock.
   * - ``gib_mshr_file``
     - MSHRs with their target lists, the data slots (merge RAM and fill RAM) and the
       fill queue.
   * - ``gib_victim_buffer``
     - Dirty victims until their write response, probed by every lookup.
   * - ``gib_bank_rsp``
     - Hit read buffer (line RAM, header queue, half-line bypass), hit write buffer and
       the fill response buffer (descriptors, line RAM, drain).
   * - ``gib_atomic_unit``
     - Atomics and exclusives unit (:doc:`atomic`): line locks, atomic fetch table, ALU and
       the A3 line write, exclusive monitor. Its sources are listed in ``gib_bank.f``.
   * - ``gib_bank_evt``, ``gib_bank_evq``
     - Prefetch and error event queues, registered performance pulses, dirty-line count.

The operation record ``gib_bank_pkg::op_t`` travels with each pass from T1 to D2: its
source (``src_e``: new request, prefetch, fill, scrub, refetch), the line request header
(``line_req_t``, with the index ``wdb_idx`` of its write data buffer entry; no data), the
replay entry it holds, the MSHR it names, the action decided at T3 (``act_e``) and its
wait condition (``wait_e``) if it replays, and the flags that later stages read
(``rf``: may come back as a refetch at D2; ``fr``: a fill with targets).

**Decision (EXOKAY).** ``op_t`` carries no separate EXOKAY flag: an exclusive write reaches
a write action (hit write, full-line write, merge, allocation) only when the monitor was
armed for it at T3, and is answered ``ACT_RESP`` OKAY otherwise, so the operation code and
the action tell D2 which answer is EXOKAY. A target of an MSHR carries an ``excl`` bit
(``mshr_tgt_t``) for the answers given by the fill response buffer.

Storage
-------

Line-wide data lives in RAM wrappers (``gib_ram_1r1w``, ``gib_ram_1p``), never in the
queues or the pipeline registers: the input queues, T1 to T4, the replay queue and the
scrub queue hold headers and buffer indices only. Only the data stages carry one line: the
data RAM output and its syndrome (D1), the corrected line (D2, combinational), the staged
D3 write, the four half lines of the read output queue and the victim buffer's
``wb_o`` register.

.. list-table:: Line buffers of one bank (the wrapper keeps fewer than 32 words of at most 4,096 bits in flops, other arrays on register-file macros)
   :header-rows: 1
   :widths: 24 22 54

   * - Buffer
     - Size (main / smallest)
     - Written, read, freed
   * - Write data buffer
     - 16 / 4 x (512 + 64)
     - Written at bank entry; read at D1; freed at D2 (see below).
   * - MSHR merge RAM
     - 16 / 4 x 512
     - Slot of an MSHR: a write's bytes, read at the write's D1, merged and written at its
       D2; read by the fill's D1.
   * - MSHR fill RAM
     - 16 / 4 x 512
     - The fill's line, written in the cycle ``fill_i`` arrives; read by the fill's D1.
   * - Output line RAM: hit read buffer, fill response buffer, victim buffer lines
     - (4 + 4 + 8) / (4 + 4 + 2) x (512 + 8)
     - One ``gib_ram_1r1w`` in ``gib_bank_rsp``. Written at D2 (a pass writes at most
       one line: a read hit, a fill's merged line or a dirty victim with its poison bits);
       read one line ahead into the read output queue and for the victim buffer's
       writeback.

Write data buffer
-----------------

``gib_bank_wdb`` holds ``CFG.wdb_entries`` entries (main 16, smallest 4) of a line and its
64 strobes. The request crossbar holds one write data credit per entry and sends a flit with
write data (``op_has_wdata``: write, atomic, exclusive write) only with one, beside the
header; so an entry is always free when such a flit arrives, and the bank allocates the
lowest free entry in that cycle, writes the data and enters the flit into the demand queue
with ``wdb_idx`` set (zero for other flits).

**Read.** The buffer has one read port, used only at D1 by the pass in D1, so there is no
conflict: a write hit, a full-line write (hit or miss), a write merging into a pending MSHR
and a write miss that allocates read their entry at D1; the data is at the RAM output in
D2, where the data array merge, the data array write staging and the MSHR slot write take
it. A write that replays or is refetched reads it again on its later pass.

**Free.** At D2, for a pass with write data that leaves for good: its bytes went into the
data array write (write hit, full-line write) or into its MSHR's slot (merge, write miss),
or it was answered without a write (an exclusive write not armed, or an atomic not
performed, ``ACT_RESP``), or it is an atomic that executed (``ACT_ATOMIC``: the atomics unit
captures the write data at D2, :doc:`atomic`). An atomic that allocates an MSHR to fetch its
line keeps its entry, which then also names its atomic fetch table entry. A replayed request keeps its entry through the replay queue; a write
sent back as a refetch at D2 keeps it through the scrub queue. One entry is freed a cycle
at most (one pass in D2), and ``wd_credit`` pulses in the next cycle. An entry is read at
the earliest five cycles after its allocation, and freed at least that late, so an
allocation and a free never name one entry in one cycle.

Pipeline and latency
--------------------

.. list-table:: Stages of one pass (request ``req_i.valid`` in cycle *k*, queue empty)
   :header-rows: 1
   :widths: 12 14 74

   * - Cycle
     - Stage
     - Work
   * - *k*
     - T1
     - The empty input queue is bypassed; input selection; tag RAM read of every
       powered way at the set.
   * - *k* + 1
     - T2
     - Even parity check of every entry; tag compare on all ways; a refetch marks its way
       to invalidate (or to keep, for an L1's copy) if the line there is still clean.
   * - *k* + 2
     - T3
     - Hit way; MSHR and victim buffer lookups (combinational, same cycle); hazard
       checks; response buffer room; action.
   * - *k* + 3
     - T4
     - Replay queue line check; victim select; MSHR and victim buffer room;
       tag and PLRU writes; data RAM address of the one way to read (only that way's
       RAM is enabled).
   * - *k* + 4
     - D1
     - Data RAM output of the selected way; syndrome of the eight words registered; read
       of the write data buffer entry and of the MSHR slots the pass needs.
   * - *k* + 5
     - D2
     - Correction; read response into the read output queue (when it has room and no
       older hit waits) or the hit read buffer's line RAM; write response into the hit write
       buffer; dirty victim line into the victim buffer; write bytes merged into an MSHR
       slot; a fill's merged line into the fill response buffer; write staged.
   * - *k* + 6
     - out
     - ``rd_ret_o.valid`` with the first half a read hit returns (the half of its first
       beat), from the read output queue; the other half of a read that spans both halves
       follows in *k* + 7. D3: a staged write is written into the data RAM.

A read hit therefore takes six cycles from ``req_i.valid`` to its first half on
``rd_ret_o``, the bank's share of the ten-cycle read-hit budget of :doc:`architecture`
(Read-hit latency budget). The bank takes one pass a cycle; a pass that writes tags
takes two cycles of T1 (see below), so a stream of read hits to lines that are not
prefetched runs at one a cycle and a stream of write hits at one every two cycles.

**Tag write bubble.** A pass whose action writes a tag entry at T4 (fill, write hit,
miss allocation, full-line write, scrub, parity invalidation, the first demand hit to a
prefetched line) sets ``blk``: T1 takes nothing in that cycle, so the tag RAMs are never
read and written in one cycle. The empty slot reaches T4 three cycles later, in the cycle
in which the blocking pass is in D3, so its data RAM write never meets a T4 read: the data
RAM sees at most one access a cycle.

**Atomic write slot.** An atomic that hits (``ACT_ATOMIC``, T3 in *k* + 2) reads its line at
T4 like a write hit (tag write bubble) and answers at D2 (*k* + 5) like a read hit: read
return with the line before the atomic, write done. The atomics unit computes the new line
in A1 and A2 and stages it for the data array at A3 (*k* + 8) in place of the D2 pass: the
slot is empty, since T1 took nothing in the atomic's T4 cycle. T1 takes nothing at A1
(*k* + 6), so no T4 reads the data RAMs in the write cycle *k* + 9; for an AtomicCompare it
takes the compare's dirty step there (source ``SRC_ATDIRTY``: tag read at T1, at T4 the
dirty bit set if the compare matched, no data RAM access). From T3 to A3 the line is locked
(:doc:`atomic`, Line lock and hazards).

T1: input selection and admission
---------------------------------

Each cycle T1 takes at most one operation, in the priority order of :doc:`ordering`
(Pipeline input priority): in an atomic's write slot only the dirty step of an
AtomicCompare (``SRC_ATDIRTY``, Atomic write slot above); otherwise a fill from the MSHR
file's fill queue, a snoop entry's update pass, a ready replay entry, the scrub queue (a
rewrite, or a refetch), a maintenance step pass, a new demand request, a prefetch. Nothing
is taken while the tag sweep runs (``init_busy``) or in a tag write bubble. The replays
outrank the scrub queue; a refetch still enters: a request that meets a refetch's set or
line lock waits (``WAIT_REFETCH``, Replay queue) for a refetch from the scrub queue at T4
or a freed locking entry, so each wake-up of such waits follows a scrub queue pop or an
entry's free and makes each waiting entry ready once, and the other replays come back
ready only while causes last that do not depend on the refetch (:doc:`ordering`, Pipeline
input priority).

**Admission.** A new request or a prefetch enters only while the replay queue has more
free entries than the operations in flight that may still need one (:doc:`ordering`,
Replay admission): the lookups without an entry in T2 to T4, the read hits and partial
write hits in D1 and D2 (a pass that finds an uncorrectable word in a clean line comes
back as a refetch) and the entries of the scrub queue. Every such operation may be replayed at its T4, so the queue
always has an entry for each of them and a replay never has to stall or drop a demand
request. A replayed request keeps its entry until it leaves the pipeline for good; fills
and scrub rewrites never need one. Since its entry is already counted, a refetch leaves
the scrub queue for T1 without a further check.

**Decision (replay depth and writes).** A flit with write data that waits in the replay
queue (a write miss with no MSHR free, a write behind a pending fill) holds its write data
buffer entry, so at most ``CFG.wdb_entries`` of them wait there at once. ``cfg_check``
requires ``CFG.replay_depth`` >= ``CFG.wdb_entries`` + 4, so with every write data buffer
entry held by a waiting write the queue still has four free entries: room for the three
lookups of T2 to T4 and one more, so the admission rule keeps letting reads in and reads
to other lines keep flowing while the writes wait (``bank_wdbfull``, both configurations:
every read sent past the blocked writes is answered before the fills come). The main
configuration's queue is 20 entries for its 16 write data buffer entries (it was 16, and
then the writes filled it and stopped every read); the smallest configuration's 8 entries
meet the rule with its 4.

**Fill admission.** A fill is taken only while the fill response buffer has more free
entries than the fills in T2 to T4 (each pushes its descriptor at T4); otherwise it waits
in the fill queue and T1 takes the next source. The fill queue holds one entry per MSHR,
so it never overflows. The fill pass carries only its MSHR index; its line is already in
the MSHR's fill RAM.

**Atomic admission.** An atomic (a replay, a refetch from the scrub queue, or a new request)
is taken only when no atomic lookup is in T2 or T3 and the atomics unit's ``lk_free_t1`` is
high (a lock entry free, or its atomic in A2 or A3); otherwise it waits for that cycle: the
replay queue offers nothing when its oldest ready entry is an atomic (it keeps its age), a
refetched atomic stays in the scrub queue, a new atomic at the head of the input queue stays
there and T1 takes no prefetch behind it; T1 takes the next source by priority. Then the atomic finds a lock entry free at its T3, since
only the atomics in T2 and T3 could have set a lock in between (:doc:`atomic`, Decision
(atomic admission at T1)). A replayed atomic takes the first slot that admits one before any
new atomic, so no atomic is refused a lock entry while younger atomics take it.

T2 and T3: compare and hazards
------------------------------

T2 computes, per way, parity (an entry is good when the XOR of all its bits is 0),
valid (powered way, good parity, valid bit) and hit (valid and tag equal). A way with bad
parity met by a lookup or a scrub is marked for invalidation and logged at T4.

T3 decides the action, checking in this order (a prefetch is also dropped on a hit or a
pending MSHR):

.. list-table:: T3 decisions (a prefetch is dropped where a demand request would replay)
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Action
   * - fill
     - ``ACT_FILL``: install at T4 (tag write, PLRU update, MSHR release).
   * - scrub
     - ``ACT_SCRUB`` if its way still holds the line and no older pass writes the set,
       else dropped.
   * - an older pass to the same set in T4, D1 or D2 writes tags or data (``sset``), or
       the set is locked (a refetch in the set waits in the scrub queue or is in T2 or
       T4), or the line is locked (a refetch of the line waits in the replay queue)
     - replay: a stale tag read alone retries at once (``WAIT_NONE``); a set or line lock of
       a refetch, with or without a stale tag read, waits until a refetch from the scrub
       queue passes T4 or T4 frees a locking entry (``WAIT_REFETCH``), since the pass must
       not use the line before the refetch has invalidated it; if the line is also locked by
       an atomic, the replay waits for that lock instead (``WAIT_LOCK``, next row). A
       refetch in T2 or T4 does not lock a request of its own line that holds a line-locking
       entry (a refetch that replayed): among those the line locks' age order decides.
       Between two refetches of a set: a refetch in T3 is not locked by a refetch of its set
       in T2, behind it, but if that one is of another line it allocates nothing in that
       pass (that line may be dirty by its write's own T4 and must not become a victim).
       Unless an L1 may hold its line it then replays, ready at once (``WAIT_NONE``): at T4
       it invalidates its way as any refetch does, unless its tag read was stale, and comes
       back as an ordinary request, which the other refetch's locks hold like any (waiting
       for that refetch instead would deadlock, since that one, behind it, is locked by it
       at T4); if an L1 may hold it, it goes on down this table, where each row it can reach
       (a victim entry, a timed-out snoop, a snoop entry of the line, its back-invalidation)
       allocates no way. It is still locked by the scrub queue's younger refetches of its
       set and by a refetch of its set in T4.
   * - the line is locked by an atomic (a lock entry, or a fetched line waiting for its
       atomic)
     - replay until that lock is released (``WAIT_LOCK`` on the lock's identifier,
       :doc:`atomic`, Decision (waiting for a lock)); a scrub is dropped, a prefetch too.
   * - exclusive write, the monitor not armed for it (:doc:`atomic`, Exclusive monitor)
     - ``ACT_RESP``: write done OKAY, nothing written; or ``WAIT_RSP``. An armed exclusive
       write is a write from here on (write done EXOKAY). An exclusive write that comes back
       as a refetch counts as armed: it was armed at its first pass, and the set lock has
       kept every other request out since.
   * - atomic, illegal or its fetch failed
     - ``ACT_RESP``: SLVERR (on the read return too, data zero, for Load, Swap and
       Compare); or ``WAIT_RSP``.
   * - read or exclusive read (either read-allocate hint, not a refetch, not in a
       cache-as-RAM window, not a tracking read of the snoop filter) that misses in the tags,
       its line in a victim entry whose line is written (queued or sent)
     - ``ACT_VB_READ`` (``hr``) with hit read buffer room, else ``WAIT_RSP``: answered from
       the entry's line, without waiting for its write response and without a memory read
       (`Victim buffer`_, Served reads).
   * - line in the victim buffer
     - replay until that entry's write response (``WAIT_VB``); except a read hit (a prefetch
       is dropped on the hit) to a line whose entry is *kept* (written back by a clean, which
       leaves the line valid and clean with the entry's data): it goes on to the hit rows
       below (:doc:`maint`, Victim buffer). A refetch waits (it invalidates its way).
   * - hit, atomic
     - ``ACT_ATOMIC`` (lock set, ``blk``, ``sset``, ``hw``, ``hr`` when it returns data,
       ``rf``) with a free lock entry and room, else ``WAIT_RSP`` (room) or ``WAIT_NONE``
       (no lock entry: a guard, never taken since T1 admits an atomic only when it will find
       one, `T1: input selection and admission`_).
   * - pending MSHR, atomic
     - replay until its release (``WAIT_MSHR``): an atomic never merges.
   * - hit, write
     - ``ACT_HIT_WRITE`` (read-modify-write unless the write covers the line), or
       ``WAIT_RSP``.
   * - hit, read
     - ``ACT_HIT_READ``, or ``WAIT_RSP``.
   * - pending MSHR for the line
     - ``ACT_MERGE`` as a secondary target if the MSHR is not filling, has room and
       (for a write) installs the line; else replay until its release (``WAIT_MSHR``).
   * - full-line write miss
     - ``ACT_FULL_WR``: install without a memory read, or ``WAIT_RSP``.
   * - other miss
     - ``ACT_ALLOC``: MSHR allocation at T4.

Response buffer room is counted at T3 from the buffers' occupancy plus the responses
already committed by the passes in T4, D1 and D2, so a response pushed at D2 always has
room. A read hit and a partial write hit (``rf``) also need room in the scrub queue by the
same count, since either may leave a scrub or a refetch at D2. A parity error or a refetch invalidation also sets ``blk`` and ``sset`` unless the
tag read is stale (then the pass replays and reads the set again).

No line buffer is read before D1: T3 decides on tags and flags only.

T4: order, victim and execution
-------------------------------

**Per-line order.** A lookup without a replay entry looks up the replay queue for a
waiting request to its line (the tail entry of the line). If there is one, it replays
behind it (``WAIT_ENTRY``) whatever T3 decided, so requests to one line leave the replay
queue in their arrival order (:doc:`ordering`, Per-line order through replay). A
prefetch is dropped instead. A refetch is the exception while it goes ahead at T4: it is
the original request sent back from D2, and the requests of its line waiting in the replay
queue are younger (its set lock turned them away since that D2), so it does not join
behind them. A refetch that replays at T4 does not join them either: its new replay entry
locks its line until the entry is freed (the refetch goes ahead), so a lookup of the line
at T3 replays meanwhile (its own re-entry excepted), as under the set lock; of several
refetches of one line (reads that met the same word), each locks the line and one is stopped
only by the older ones, whose entries were written first. The entry is
not the line's tail when requests of the line already wait (a later request joins behind
the newest of them); otherwise it is, and later requests of the line join behind it.

**Tag writes of a replay.** A pass that replays or is dropped at T4 still writes the tag
entries of the ways it invalidates (a refetch's way, a parity error) or keeps (a refetch's
way that an L1 may hold, written back valid and clean: Snoop filter in the tag pipeline), so
it keeps ``sset`` through D1 and D2: a younger lookup of the set whose tag read came before
that write is stale and replays, and never rewrites the invalidated entry from its old copy.

**Victim select.** Allowed ways are the ways enabled by ``way_enable`` and powered,
not reserved by a pending fill of the set (each valid MSHR that installs reserves its
way in its set) nor by the atomics unit (a locked way, or a fetched line waiting for its
atomic: ``vx_ways``), and within the request's partition mask; only when the partition has no
enabled way (an all-zero mask, or every way of its mask disabled) is every enabled
unreserved way allowed. A miss whose partition's ways are all reserved replays.
**Decision (every way disabled).** When ``way_enable`` is clear for every way that is powered
and not shutting down, the enabled ways are taken to be the ways powered and not shutting
down (:doc:`maint`, Ways, enables and partitions): the partition mask is applied to those,
and dropped when it leaves none. The maintenance engine never shuts down the last way, so a
miss always has a way to allocate into; a replay that could only end when software sets a
``way_enable`` bit would hang the request. ``gib_plru`` picks the lowest allowed
invalid way, else walks the tree. An allocation finding no allowed way (every allowed way
reserved) replays until an MSHR is released (``WAIT_FILL``).

**Resources.** An allocation needs a free MSHR (a prefetch needs more free MSHRs than
``CFG.mshr_demand_reserve``; each MSHR has its own data slot) and, for a dirty victim, a
free victim buffer entry; without one it replays (``WAIT_MSHR_ANY``, ``WAIT_VB_ANY``) and a
prefetch is dropped.

**Atomics and exclusives.** An atomic's allocation (its line fetch: write-allocate, no
target) also writes the atomic's replay entry, waiting for that MSHR (``WAIT_MSHR``), and
records it in the unit's fetch table. An ``ACT_ATOMIC`` that replays here (per-line order)
releases its lock (``t4_cancel``). The monitor is updated from the final action: an
exclusive read that reads the line (hit, merge, allocation) arms its {port, ID}; a performed
write (hit write, merge, allocation, full-line write) or an atomic disarms the line, keeping
the writer's own entry except for an exclusive write; a maintenance invalidate pass disarms
the line of every way it makes invalid (its line rebuilt from the stored tag, the set and
the bank); a pass whose tag parity error invalidates ways disarms every line of its set
(the lost lines' addresses are unknown). The monitor's arms go to the other banks on ``excl_arm_o``, whose monitors
clear their entries of the pair (:doc:`atomic`, Exclusive monitor).

**Execution.** In the same cycle T4 writes the tags (invalidations; dirty bit of a write
hit, of an atomic other than AtomicCompare, and of a matching AtomicCompare's dirty step
(``ACT_AT_DIRTY``, :doc:`atomic`, Decision (dirty step of an AtomicCompare)); prefetched bit
cleared on the first demand hit; the victim removed at allocation; the new line of a
full-line write or a fill, with its fill latency saturated to 10 bits), updates the PLRU
(MRU, or LRU for a prefetch fill with LRU insertion), sets the data RAM read address (the
hit way, or the dirty victim's way), allocates, merges into or releases the MSHR, allocates
the victim buffer entry, and writes or frees the replay entry. A read miss with read-allocate
clear allocates an MSHR that does not install (no victim).

Replay queue
------------

``CFG.replay_depth`` entries in flops (main 20, smallest 8; at least ``CFG.wdb_entries`` + 4,
see `T1: input selection and admission`_). An entry is free, waiting,
ready or in flight. T4 writes a new entry or updates the entry the replayed request holds,
with its wait condition:

.. list-table:: Wait conditions (``gib_bank_pkg::wait_e``)
   :header-rows: 1
   :widths: 26 74

   * - Condition
     - The entry becomes ready when
   * - ``WAIT_NONE``
     - at once (same-set hazard: a stale tag read; no free lock entry for an atomic, a
       guard never taken: retry).
   * - ``WAIT_REFETCH``
     - from the cycle of the entry's T3 on, a refetch from the scrub queue passes T4 or T4
       frees an entry that locks a line, in any set (where a refetch lock met at T3 ends or
       changes; the entry checks its locks again at T3; see below).
   * - ``WAIT_LOCK``
     - line lock ``wait_idx`` of the atomics unit (a lock entry, or a line fetched for an
       atomic) is released, in this or the previous cycle, or is not held.
   * - ``WAIT_MSHR``
     - MSHR ``wait_idx`` is released (in this or the previous cycle, or is already free).
   * - ``WAIT_MSHR_ANY``
     - an MSHR is free, or a fill enters T1 (its MSHR is free by this request's T4).
   * - ``WAIT_VB``
     - victim entry ``wait_idx`` is freed by its write response.
   * - ``WAIT_VB_ANY``
     - a victim entry is free.
   * - ``WAIT_ENTRY``
     - replay entry ``wait_idx`` (the older request to the line) has left the queue.
   * - ``WAIT_RSP``
     - both hit response buffers have room.
   * - ``WAIT_FILL``
     - any MSHR is released (a way reservation ended), or none is valid, or a fill
       enters T1.

The previous cycle's release pulses are kept, since a T3 check may have seen an MSHR,
victim entry or lock valid one cycle before the T4 write. Each entry holds its own wait
index and compares it with the release vectors (MSHR, victim entry, lock identifier): no
entry is searched for. ``WAIT_REFETCH`` has no index and wakes every entry waiting on it:
the set lock that a refetch holds from its scrub queue entry through its T2 to its T4 ends
at that T4, where the refetch goes ahead or replays with a new entry that locks its line;
every lock of a refetch that replayed (its line lock, and the set lock from each later
pass's T2 to its T4 while it stays a refetch) ends when T4 frees that entry, so a request
that met a replayed refetch in T2 or T4 waits for that free. Passes of replayed refetches
are no events, so refetches that are turned away again and again wake no one; each event
follows a scrub queue pop or an entry's free. No request waits for the free of an entry
that waits for it in turn: a replayed refetch waits behind the line lock of an older
entry of its line only, and that entry is not locked by the refetch (above). An entry written at T4
is woken by an event of the cycle before its write (its T3 saw the lock then; the event may
be of another set, and the entry then meets its lock again at its next T3); the event of
the write cycle is its own pass (the only one at T4), which ends no lock it met. ``WAIT_MSHR_ANY`` and ``WAIT_FILL`` also
clear when a fill enters T1: its MSHR is released at its T4, three cycles later, and a
request woken then re-enters T1 at the earliest in the next cycle, so it reaches T4 just
after the release instead of about five cycles later (the MSHR's idle time between release
and its next allocation counts in the miss-bandwidth budget). If another request takes the
MSHR first, the woken one replays again. Ready entries re-enter T1 oldest first,
ahead of new requests (:doc:`ordering`, Hazards that send a request to the replay queue):
an age matrix of ``replay_depth`` x ``replay_depth`` bits records, for each entry, which
entries in use were written before it; a new entry is younger than every entry in use and
an entry keeps its age while it replays again. An atomic that is the oldest ready entry is
offered only while T1 admits an atomic (``atomic_ok``, `T1: input selection and admission`_);
otherwise the queue offers nothing in that cycle. An entry in flight is freed at T4 when its
request goes ahead or rewritten when it replays again.

**Measured replays.** Counted by a probe on the replay queue's writes (each one is later one
re-entry into T1) and on T3, in ``bank_atomic`` (main configuration seed 1, smallest seed 2),
with requests on a locked line retrying at once, and with them waiting for the lock
(``WAIT_LOCK``; this design, which also has the dirty step of an AtomicCompare):

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - ``bank_atomic``
     - retry at once (``WAIT_NONE``)
     - ``WAIT_LOCK``
   * - main: replay queue writes; T3 lookup passes; passes on a line lock
     - 1,039; 1,863; 41
     - 1,026; 1,858; 40 (48 entries written ``WAIT_LOCK``)
   * - smallest: replay queue writes; T3 lookup passes; passes on a line lock
     - 1,192; 1,985; 76
     - 1,210; 2,004; 78 (101 entries written ``WAIT_LOCK``)

The difference is within the variation that any change of timing gives this test (its
traffic and backpressure are random per cycle): the lock is met by about 2 % to 4 % of the T3
passes, nearly always once per request, because the atomic's same-set hazard (T4 to D2)
covers the first half of its lock and a retry takes at least four cycles to come back. Most
replays of the test are same-set hazards of the writes in its one set (``WAIT_NONE``, 779 of
1,026 in the main configuration). The wait matters where a lock is held longer than a retry:
a line fetched for an atomic stays locked from its fill until the atomic executes. The line of each entry that is the newest of its
line is marked tail, so a joining request finds exactly one predecessor.

Tag array
---------

One ``gib_ram_1p`` per bank, ``CFG.sets_per_bank`` deep, one word per set holding the
entries of every way (way *w* at bits *w* x entry width upwards). Entry, from bit 0: tag,
valid, dirty, prefetched, fill latency (10 bits), even parity (:doc:`architecture`, RAM
inventory). Every pass reads its set at T1, a fill included; a T4 write writes the whole
set word: the new entries of the ways it changes and, for the others, the set as the pass
knows it. The RAM has no write mask, so a one-way update is a read-modify-write whose read
is the pass's own T1 read. That read is current for every pass that writes: a lookup or a
scrub whose set was written by an older pass after its T1 read is stale at T3 and replays
(or is dropped) without writing tags; a fill, which never replays, takes the set words
written in the two cycles before its T4 (the only writes that can fall between its read
and its write, since T1 is idle in a tag write cycle) from two forwarding registers. The
forwarding registers (set number and set word) are reset with their valid bits: the
forwarding is selected by the valid bits, but in the synthesized netlist started from
unknown values the optimized select logic otherwise carried the unknown words into the other
ways of a bank's first tag write, and a later read of that set into a tag parity error.
After reset a sweep writes the all-zero entry (invalid, good parity) to every set, one set
a cycle, while ``init_busy`` holds the pipeline. The RAM is powered while any way is and
not in retention; the entries of a way that is shut down are kept and ignored
(``way_live``).

**Decision.** The architecture of record gives one tag RAM per way. In the smallest
configuration a way's RAM is 64 x 39 bits (2,496 bits), which the wrapper then kept in
flops (its limit was 4,096 bits), so each became flops with a 64:1 read multiplexer; one RAM of 64 x 156 bits per bank
maps onto one ``fakeram7_64x256`` macro instead (main configuration: 256 x 576 bits, four
macros instead of 32). Synthesized, the bank of the smallest configuration fell from
163,965 to 117,729 cells (32,045 to 22,247 flops) with this change (Synthesized size,
below), so the bank keeps one tag RAM.

Pseudo-LRU
----------

A tree of ``num_ways - 1`` bits per set in a ``gib_ram_1r1w`` (main 256 x 15, smallest
64 x 3: both 32 entries or more, so on register-file macros), read at T1 beside the tags
and written at T4. Node *n* has children 2\ *n* + 1 and 2\ *n* + 2; the victim walk
follows the node bits but turns to the other child when the pointed subtree holds no
allowed way. MRU insertion points every node on the way's path away from it; LRU insertion
points them toward it.

**Forwarding.** The state read at T1 is carried with the operation to T4 (the pipeline
advances every cycle, so the copy is three cycles old there). An update written at T4 in
cycle *c* is not seen by a read of the same set in *c* (the RAM returns the old word on a
same-address read and write): ``gib_plru`` keeps that update one cycle and applies it at
T2; updates in *c* + 1 and *c* + 2 meet the operation in T2 and T3 and replace its copy on
its way to T3 and T4. Each forwarded value is the whole set as the update wrote it, so the
latest wins and T4 sees the state as if every older update had been written. After reset a
sweep writes every set to zero beside the tag sweep (``init_busy`` covers both). No stage
reads a set's state out of a flop array: in the main configuration that was a 256-to-1
multiplexer of 3,840 flops at two indices feeding the victim select, which also dominated
the main configuration's technology mapping. The checker ``gib_plru_chk`` compares every
T4 copy with a flop shadow of the state; ``bank_plru`` checks every victim against the
testbench's own tree PLRU.

Data array and ECC
------------------

One ``gib_ram_1p`` of 576 bits per way: eight (72, 64) SECDED codewords in word order.
Only the way selected at T4 is enabled. D1 registers the syndromes; D2 corrects the words
and reports, per word, correctable and uncorrectable. D2 then:

- for a read hit: pushes the line into the hit read buffer with SLVERR on each 128-bit
  granule that holds an uncorrectable word; a correctable word leaves a rewrite (scrub) in
  the scrub queue; an uncorrectable word in a clean line sends the read back through the
  scrub queue as a refetch (the way is invalidated at its T4 and the read misses) instead
  of answering (a tracking read of the snoop filter frees its grant entry); an
  uncorrectable word in a dirty line leaves a rewrite that poisons it. A refetch of a line
  that an L1 may hold back-invalidates it first and keeps the way until then (Snoop filter
  in the tag pipeline);
- for a write hit: merges the bytes of its write data buffer entry by strobe into the
  corrected line and stages the write. A partial write that finds an uncorrectable word in
  a clean line is not performed: it goes back through the scrub queue as a refetch, keeping
  its write data buffer entry, and answers nothing yet (:doc:`errors`). Its own T4 has
  already set the dirty bit, so the refetch invalidates its way whether clean or dirty
  (and takes the line off the dirty count), then misses, allocates an MSHR and merges its
  bytes into the slot; the fill installs the fetched line with the write merged and
  answers the write. From D2 until the refetch's first T4 the set is locked: a lookup in it
  replays, so no other request sees or dirties the line, or evicts it as a dirty victim,
  meanwhile (a refetch is rare, so the set lock costs nothing measurable). A refetch that
  replays at its T4 (for any cause: no free MSHR, victim entry or allowed way, a bandwidth
  cap, a stale tag read, another refetch's lock, a snoop entry, a back-invalidation) locks
  its line instead from its replay entry until it goes ahead (`T4: order, victim and
  execution`_, Per-line order), and while it stays a refetch each of its later passes
  locks the set again from its T2 to its T4. A refetch whose
  tag read turns out stale at T3 replays as a refetch (it has not invalidated yet) and
  then takes the hit way. A partial write into an
  uncorrectable word of a dirty line answers SLVERR and leaves that word's bytes
  unchanged;
- for an atomic (``ACT_ATOMIC``): with no uncorrectable word, pushes the read return (the
  line as read) and the write done, OKAY, and hands the corrected line and the write data to
  the atomics unit, which writes the whole line re-encoded at A3 (so correctable words are
  repaired, no scrub is queued); an uncorrectable word in a clean line sends it back as a
  refetch (the refetch invalidates the way whether its T4 set the dirty bit or not, as for a
  partial write); in a dirty line it is not
  performed: SLVERR on the write done and on every response of the read return (the line as
  read), and a rewrite that poisons the word is queued;
- for a dirty victim: sends the corrected line with a poison bit per uncorrectable word
  to the victim buffer;
- stages the D3 write: every word re-encoded, a word that was uncorrectable and is not
  wholly overwritten stored poisoned (check bits XOR ``ECC_POISON_MASK``); a write of all
  eight bytes of a word clears its poison.

One error event per access, the most severe for the lowest failing word
(``ERR_ECC_UNCORR``, ``ERR_ECC_UNCORR_VICT`` for a victim, with the victim's line, else
``ERR_ECC_CORRECTED``);
the scrub's own re-read is not logged again. The scrub queue (four entries) holds rewrites
and refetches in order and feeds T1 after the replay queue; T3 reserves an entry for every
read hit in flight, so no scrub is skipped and no refetch is answered instead (its checker
asserts that a push always finds room).

MSHR file
---------

``CFG.mshrs_per_bank`` entries (main 16, smallest 4). Each holds the line, set, reserved
victim way, install and prefetch flags, insertion level, PC and partition of the primary,
allocation and issue times, a target list of the primary and up to
``CFG.mshr_secondaries`` merged targets (``gib_bank_pkg::mshr_tgt_t``: read or write,
exclusive, port, slot) and a byte mask of merged write data. Each entry has a data slot in two
``gib_ram_1r1w`` of one line per entry:

- the merge RAM holds the bytes of the writes merged into the MSHR (a write miss that
  allocates, and each write merged as a secondary target). A write reads the slot at its
  D1 with its write data buffer entry and writes slot bytes under its strobes, the other
  bytes unchanged, at its D2, where its strobes are also ORed into the mask (cleared at
  allocation). A second write to the line replays on the set hazard until the first has
  left D2;
- the fill RAM receives the memory line whole in the cycle ``fill_i`` arrives (no ready,
  no capture queue of lines).

The platform RAM has no write mask, so the fill is not merged into the merge RAM as it
arrives; the merge happens when the slot is read: the fill's D1 reads both RAMs and its D2
takes each byte from the merge RAM where the mask is set, else from the fill RAM. The mask
travels from the fill's T4 (where the MSHR is released) to its D2 in two registers of the
MSHR file. A newly allocated MSHR writes its slot at its own D2 at the earliest, after the
old fill's D1 read.

An MSHR allocated by an atomic has no target and accepts no secondary (``mc_room`` low):
requests to its line replay behind the atomic, which is the first to use the fetched line.

Miss requests leave on ``miss_o`` with ``ARID`` = ``{bank, entry}``, chosen by
``gib_mshr_issue``: the oldest waiting miss of the best bandwidth class of its partition,
through a staged register that a ``HELD`` (or, with a better miss waiting, ``SOFT``) miss
leaves again without a handshake; with regulation off this is allocation order, as an issue
queue gives (:doc:`bwreg`, Issue decision). The same module counts each partition's waiting
misses and gives T4 the allocation blocks of the per-bank cap and the minimum-share reserve
(``bw_block``): a demand miss they block replays with ``WAIT_BW`` on its partition and a
prefetch is dropped (:doc:`bwreg`, Per-bank cap and replay, Prefetch drop rule). Each victim
buffer entry records the partition of the allocation that evicted its line, none for a
maintenance step, for the writeback counters (:doc:`bwreg`, Writeback accounting).
Following :doc:`interfaces` (Decision (time stamps)), the MSHR's issue stamp is ``now`` at
allocation (T4) and the access time it keeps for the fill's event is ``now`` at the
demand's T3 (the same time its own prefetch events carry). A fill is written into its
fill RAM at once, its entry marked filling (no target merges after that) and its
{entry, response, latency} queued for T1 (one queue entry per MSHR); the fill latency is
``now`` at the fill's arrival minus the issue stamp, modulo 2^16. At the fill's T4 the tag
is installed (unless the memory answered an error or the MSHR does not install), the
targets are handed to the fill response buffer and the MSHR is released; at its D2 the
merged line is staged for the data array and written into the fill response buffer.
Port backpressure therefore never lengthens an MSHR's hold: from the fill's arrival the
MSHR is held four cycles (the fill queue falls through when empty, so the fill is in T1 in
its arrival cycle, and in T4 three cycles later) when the fill response buffer has room.
A write that merged in the fill's arrival cycle (its T3 saw the MSHR not yet filling) is in
D2 in the fill's T4: its strobes are forwarded into the mask the fill takes.

Victim buffer
-------------

``CFG.victims_per_bank`` entries (main 8, smallest 2). An entry is allocated at the miss's
T4 for a dirty victim, receives the corrected line and its poison bits at D2, is queued
for ``wb_o`` in arrival order (its line in the output line RAM of ``gib_bank_rsp``, read
on request into a line register that drives ``wb_o`` until taken), and stays allocated, matching lookups at T3, until its write response returns
on ``wb_done_i`` whatever that response is (the memory interface logs a write error).
``vb_high_water`` is registered: occupancy at or above ``CFG.victim_high_water``. The
buffer drains independently of the pipeline, so a fill never waits for it.

**Kept entries.** ``gib_bank`` keeps one *kept* bit per entry beside the buffer
(``vb_kept_q``, written with the entry's allocation at T4): set when the allocation is a
clean's writeback (T4's operation kind ``MOP_CLEAN``, a maintenance clean or an eager clean:
the line stays valid with dirty = 0 and the entry's data), clear for an eviction or a
clean-invalidate. The lookup's match gives T3
the matching entry's bit (``vc_kept``): a read or exclusive read that hits the line goes
ahead as a read hit (:doc:`maint`, Victim buffer), a prefetch is dropped on the hit; a
tracking read of the snoop filter waits for the write response (``WAIT_VB``), so that no L1
holds a line while its clean's writeback is outstanding (a snoop could otherwise bring dirty
data into the line and an eviction give it a second victim entry); a
write, an atomic, an exclusive write, a refetch and any other miss of the line still wait for
the write response (``WAIT_VB``), so no newer copy reaches memory ahead of the older one and
no memory read of the line passes the writeback; a read that misses in the tags is served
(below). Measured by ``top_maint_clean_read``: reads of lines being cleaned answer within the
read-hit latency while every write response is still outstanding.

**Served reads.** A read or exclusive read that misses in the tags while its line is in a
victim entry whose line has been written into the output line RAM (the entry queued, held or
sent: ``cam_ready``) is answered from that line (``ACT_VB_READ``): T3 reserves hit read
buffer room as for a read hit (else ``WAIT_RSP``), T4 applies the per-line order (behind a
request of the line waiting in the replay queue, ``WAIT_ENTRY``) and then reads no data RAM,
writes no tag, no pseudo-LRU state and no MSHR, and pins the entry (``pin_en``); D2 pushes a
hit read buffer header that names the entry instead of a line (`Response buffers`_). The
response buffers read the entry's line like a hit line from the RAM (``unpin_en``), and each
128-bit granule holding a word whose poison bit is set answers SLVERR, as for a dirty line's
uncorrectable word; the other granules answer OKAY, or EXOKAY for an exclusive read, which
arms the monitor as a read hit does. No ECC event is logged (the victim's ``ERR_ECC_UNCORR_VICT``
was, at its eviction). The read counts as a hit (``perf.hit``) and sends no prefetch event.
It does not touch the entry's writeback: a held victim stays held, no ``vb_probe`` is raised
and DRAM is not woken. A pinned entry is not allocated again, even after its write response
has freed it, until every pin is released, so its line stays in the RAM for the reads that
took it; pins are counted per entry, at most ``SERVE_MAX`` (the hit read buffer's depth,
four) since each pin holds hit read buffer room, and the entry's lookup match ends at its write
response as before. Latency: the header is pushed at D2 (*k* + 5) and the line read from the
RAM one cycle later at the earliest, so the first half is offered in *k* + 8 on an idle bank,
two cycles after a read hit's (the line is read from the RAM instead of going straight into the
read output queue); at the top level at most the read-hit target plus two, 12 cycles from the
AR handshake (``top_wbatch_serve``). A write, an atomic, an exclusive write, a refetch, a
prefetch (dropped), a maintenance line step and a tracking read of the snoop filter still
wait for the write response: a tracking read's answer must take a grant and make the L1 a
holder in the directory (:doc:`snoop`, Decisions at T3), which an answer from the entry
would not, so it misses after the write response and is fetched.

**Decision (served reads answer only).** A served read installs nothing, whatever its
read-allocate hint (a read with the hint clear, ReadOnce-like, is served the same way): the
entry must still write the line back, and a line re-installed clean beside a dirty entry would
need the entry kept and the line's later writes held behind the writeback, as for a clean;
answering only leaves the tags, the pseudo-LRU state and the entry's writeback exactly as
without the read, so nothing a write or a miss waits for changes. A later read of the line is
served again, until the write response frees the entry; then it misses and reads memory, which
then holds the written line.
Write-back batching (:doc:`wbatch`): while the memory interface's ``wb_hold`` is high no
entry leaves the send queue; queued entries are then held (still allocated and probed).
The buffer reports, from registers, ``vb_level`` (occupancy at or above the clamped
``WB_PARAM.LEVEL``), ``vb_forced`` (a maintenance writeback is queued: never held),
``vb_probe`` (a replay was written waiting on a held entry), ``vb_full`` (full with a victim
held) and the counts of entries that became held and are held now; ``vb_queued`` is the OR
of its entry states. An entry allocated by a maintenance step is not holdable; one
allocated by a miss or by an eager clean is.

Eager write-back (``gib_bank_eager``, :doc:`wbatch`, Eager write-back) offers clean set
passes for recently allocated sets at the maintenance step priority, only when no
maintenance operation is held or offered and no new request or prefetch waits; T4 narrows
the covered way of such a pass to the pseudo-LRU victim (``mt_eager``), and the pass's
outcome is withheld from the step unit. An idle bank's clock gate decides from the bank's
registered idle of the cycle before (:doc:`power`, Idle counter and gate enable), so the
unit's ``wake`` output (``eager_ok`` AND a pass due, that is a set listed and the interval
counter run out, an AND of two registers; the bank's ``eager_wake``) is a direct wake cause
of the bank's gate: while a pass may be offered the gate is open, and the edge that takes
the offer at T1 is delivered.

Response buffers
----------------

``gib_bank_rsp`` holds three buffers and two output queues; queues hold headers, lines are
in the RAM and in the read output queue.

The lines of the hit read buffer, the fill response buffer and the victim buffer share one
``gib_ram_1r1w`` (the output line RAM: entries 0-3 hit lines, 4-7 fill lines, then one
per victim entry; 520 bits wide for the victim's poison bits). Its write port is D2's (a
pass writes at most one line).

- Hit read buffer: four lines and a queue of four headers (port, slot, a response per 128
  bits), filled at D2 with room reserved at T3, for read hits that do not go straight into
  the read output queue (below). A header may name a victim entry instead (``hr_vb``, a
  served read, `Victim buffer`_): its hit line is left unused (the line pointers move with the
  headers, so room is counted as for a read hit), its D2 pass writes no line, it is always
  pushed into the queue (never straight into the read output queue), and its load reads the
  entry's line at the victim's RAM address, one of the queue's own reads; when that line lands,
  the granules with a poisoned word get SLVERR from the line's poison bits.
- Hit write buffer: four write responses, filled at D2. An exclusive read hit answers
  EXOKAY on every 128-bit granule without an error, a performed exclusive write EXOKAY.
- Fill response buffer: four fills. A fill with targets pushes its descriptor (target
  list, memory response) at T4 and writes its merged line into the line RAM at D2. Its
  targets are answered in order (reads into the read output queue, each target reading the
  fill's line from the RAM; writes into the write done output queue, which need no line,
  SLVERR after a memory error; an exclusive target EXOKAY when the memory answered OKAY),
  so the responses of consecutive fills follow each other while the MSHRs are already
  free. The fill head is decoded into registers (the target being answered, whether it is
  its fill's last, the fill's memory response), loaded every cycle from three candidates
  (no answer, the head target answered, the head fill's last target answered) that depend
  on registers only. A descriptor is written only at the descriptor pointer, never at an
  entry between the head and the line pointer (T1 takes a fill only with an entry free),
  so the registers equal the descriptors whenever the head line is written; the bank's
  checker asserts it.

**Read output queue.** Four half lines in flops (a header of port, slot, half, ``last`` and
two responses, and 256 data bits each), in front of ``rd_ret_o``. A line enters as the halves
its request's byte range touches (:doc:`interfaces`, Read return, Decision (halves
returned)): one entry for a read inside one half, two for a read that spans both, the half
that holds the request's first beat first (the flit's ``first_half``) and the other half
second, marked ``last``. For every read but a WRAP burst that starts in half 1 that is half
0, then half 1; a WRAP burst whose container is the whole line and whose first beat is at
offset 32 or 48 lands half 1 first, so its first beat is offered in the same cycle as any
other read's and the port starts the burst at once (:doc:`port`: the reorder buffer waits
for the half of the first beat, whichever half arrives first). The hit read buffer's headers
and the fill targets (``mshr_tgt_t.halves`` and ``mshr_tgt_t.first``, set at the MSHR
allocation or merge from the flit) carry the halves and their order. ``rd_ret_o.valid`` and
its header come from a head register, its data from the head entry, with no logic but the
entry select, and ``rd_ret_o.ready`` only advances the head pointer. At most one line
enters the queue a cycle, chosen from registered state and the cycle's D2 push only:

- room: the halves held plus the halves of the line read from the RAM in the last cycle
  (landing in this one) are at most two. This cycle's pop is not counted, so the choice
  never depends on the response crossbar: a line is read from the RAM one line ahead, two
  cycles before its first half is offered, and a line of two halves always fits when it
  lands. One half leaves a cycle without a gap: single-half lines at one a cycle, whole
  lines at one every two cycles;
- sources: the hit read buffer's head (read from the RAM), the fill head's read target
  (read from the RAM), or the read hit at D2, which goes straight into the queue when no
  older hit waits in the RAM and no read lands in this cycle (one queue write a cycle);
  otherwise it is pushed into the hit read buffer. Hits and fills alternate by line when
  both wait.

The victim buffer's read of its writeback line takes the RAM in every cycle without a queue
read, and goes first in a cycle after a queue read from the RAM (single-half lines could
otherwise be read every cycle and keep the writeback out), so neither starves.

**Write done output queue.** Two entries in front of ``wr_done_o``; the hit write buffer
and the fill buffer's write targets alternate into it while its registered count shows
room, so a fill target is answered without waiting on ``wr_done_o.ready``.

**Timing.** No path runs from the response crossbar into the line RAM's read address or
enable, or back into the read schedule: the crossbar arbitrates on the queue's registers,
and its grant (``rd_ret_o.ready``, ``wr_done_o.ready``) reaches only the output queues'
pointers. This replaces the earlier read schedule, which chose the next RAM read from this
cycle's handshakes and left the crossbar's arbitration of every bank on the path into the
twelve register-file macros of the line RAM. Latency: a read hit at D2 with the queue empty
offers its first half in the next cycle and a second half in the one after, as before; a
line read from the RAM is offered two cycles after its read; a write done one cycle after it
is queued. A bank returns read hits of one half (single-beat reads, and any read inside one
half) at one a cycle, the rate of its lookups (``top_perf_hit_narrow``).

Events, status and power
------------------------

``gib_tag_event`` forms, from the final T4 action, the prefetch events of
:doc:`interfaces`: ``PFE_DEMAND_HIT_NOPF`` for a demand hit, ``PFE_PF_FIRST_HIT`` with the
stored fill latency for the first demand hit to a prefetched line, ``PFE_DEMAND_MISS`` for
a demand miss that allocates, ``PFE_PF_USEFUL`` for a demand merge into a prefetch's MSHR
(a merge into a demand MSHR sends nothing), ``PFE_DEMAND_FILL`` with the measured latency
for the fill of a demand MSHR, and ``PFE_PF_USELESS`` for an evicted prefetched line that
was never used. A demand with the no-prefetch hint sends none of the demand events (nor
does its fill), but ``PFE_PF_USEFUL`` when it hits a prefetched line. A demand that merges
into a prefetch's MSHR makes it a demand MSHR: its PC, partition, access time and hint
replace the prefetch's for the fill's event. The bank also forms the tag parity
event and the performance pulses (hit, miss, fill and fill latency, prefetch dropped;
writeback from the victim buffer). Each flit is counted once, on its final pass: the pulses
of a pass leave ``perf_o`` only after its D2, so the hit of a read that turns into a
refetch there is withdrawn (the refetch's miss is counted instead). ``gib_bank_evt`` queues the prefetch events (up to two a
pass) in an eight-entry FIFO and the error events (an ECC event of D2 and a parity event of
T4 may come in one cycle) in a four-entry FIFO, each drained one a cycle; their checker
asserts that neither ever drops an event.

The dirty-line count follows the tag writes (a line made dirty, a dirty victim evicted)
and gives ``pwr.clean``; a dirty line lost to a tag parity error is not subtracted, so the
count may stay high, never low. After a tag parity error the count cannot be trusted
(:doc:`errors`, note 2): ``pwr.clean`` then stays low until a whole-bank sweep (clean,
invalidate or clean-invalidate) ends that recounts. A sweep recounts when it ends with no
dirty line left in the tags, which the bank knows from three conditions: it left no line
for lockdown (``done.locked`` clear); no cache-as-RAM window was active (any
``CAR_CTRL(n).EN``) in any cycle from the cycle the bank took the operation to the cycle of
its completion, both included; and no line was made dirty in a set the sweep had finished.
The window condition is needed because a clean pass leaves the window lines of its set, dirty
ones included, out of its covered ways and reports no status for them (:doc:`lockdown`,
Maintenance); a window made active or released during the sweep changes which lines the later
passes leave. A sweep that recounts restarts the count at 0, whether or not a tag parity
error came before it, and ``clean`` rises; a sweep that does not recount leaves the count as
it is, exact or suspect (so dirty window lines stay counted). A set is not finished while
a pass of the sweep over it is still to come (``t4_set_pend`` of the step unit, for the set
that T4 writes): the cursor has not issued it, or a re-issue queue entry or a pass in T2 or
T3 holds it. That pass reads the tags after the write (one in T1 to T3 meets the writing
pass as a same-set hazard and is retried) and cleans the line before the sweep ends. So a
line made dirty ahead of the sweep, or in the set a pass of it is retrying (the update pass
of a back-invalidation that pass issued, writing an L1's dirty data into the line), does
not prevent the recount; a line made dirty in a set the sweep has finished, in a way that
only a revisit still covers, or in the cycle the sweep ends, does, and leaves the count
suspect. ``pwr.idle`` is registered and high only with both input
queues, the pipeline, the post stages and scrub queue, the replay queue, the MSHRs, the
fill queue, the victim buffer, the write data buffer, the response buffers (hit read, hit
write, fill response), the event queues and the atomics unit (lock entries, fetch table,
ALU) empty, no exclusive monitor arm event on ``excl_arm_o`` and the tag sweep done.

Maintenance step unit
---------------------

``gib_bank_maint`` implements the bank side of :doc:`maint` (Bank side). It holds one
operation (``req_ready`` = no operation held, a register) and issues *step passes*: T1
operations of source ``SRC_MAINT`` that need no replay entry and are never counted by the
replay admission. They enter T1 after fills, replays and scrubs and before new requests
and prefetches; after a cycle in which T1 took a step pass while the demand input queue was
not empty, the unit offers no pass, so demand and steps alternate under load.

A pass carries its line (a line step) or a line address built from its set with tag 0 (a
set pass), and its covered ways in ``way_oh``. The operation code, the line/set mode and
the power-up mode are constant while the operation runs and are read by T3 and T4 from the
unit (``mt_op``, ``mt_line_mode``, ``mt_init``), not carried in the record.

T3 (``gib_tag_hazard``), for a step pass: a same-set hazard (``sset``), a refetch lock on
the set or, for a line step, an atomic's lock on the line: retry (``WAIT_NONE``). A line
step then waits for a pending MSHR of its line (``WAIT_MSHR``) and for a victim entry of its
line (``WAIT_VB``). Otherwise the action is ``ACT_MAINT`` with the covered ways (the hit way
of a line step, none on a miss, the mask of a set pass); it sets ``blk`` and ``sset`` when a
covered way may change (a covered valid way, a covered dirty way for a clean, always for a
power-up pass).

T4 (``gib_tag_exec``): the covered ways that are valid (parity good, way live) and not
reserved by a pending fill (``resv``, reported to the unit for a revisit) are acted on.
A covered way protected by an atomic (``at_vx_ways``) retries the pass. The lowest covered
dirty way is the pass's dirty way: a clean writes it back (victim entry, tag kept valid with
dirty = 0, prefetched bit and latency kept); a clean-invalidate writes it back and makes it
invalid together with every clean covered valid way; an invalidate makes it invalid without
a write together with every clean covered valid way. A pass that must write back and finds
no free victim entry does nothing and waits (``WAIT_VB_ANY``). One dirty line per pass keeps
the dirty-line count exact (one decrement a pass); the set is issued again (``more``) while
another covered way is dirty, for an invalidate as well. A power-up pass writes its way's
entry all zero. The written-back line takes the eviction's path: data array read at T4, D1/D2
correction and poison, victim buffer entry, ``writeback`` performance pulse from the victim
buffer, ``ERR_ECC_UNCORR_VICT`` for an uncorrectable word, which the unit also records for
``done.error`` (the ECC event of the pass's D2). PLRU and prefetch events are not changed.
A pass that writes goes on to D1 and D2 with ``sset``; one that writes nothing ends at T4.

The unit learns each pass's outcome at T4 (``mstep_res_t``): acted, or retried or waiting
with its wait condition; ``more``; a writeback; reserved ways left out. Passes in T2 to T4
and in D1 and D2 are tracked by shift registers (the pipeline has fixed latency), with the
set of each pass in T2 and T3.

- Line step: one pass at a time; a retry re-issues at once, a wait holds the step in the
  unit (MSHR released, victim entry freed, a free victim entry) and then re-issues it.
  Nothing blocks the line while it waits.
- Set-and-way, sweep: a cursor (one set, or sets 0 to ``sets_per_bank`` - 1) issues one set
  a cycle; a pass to issue again (retry, ``more``, no victim entry) is pushed at T4 into a
  four-entry re-issue queue, served first (its head waits for a free victim entry if it
  needs one). The cursor and the revisits issue only while the queue has room for every set
  pass in T1 to T4. Covered ways reserved by a pending fill are recorded per MSHR (set and
  way) and re-issued as single-way passes after that MSHR's release once the cursor is done;
  a revisit pass does not record again.
- Way shutdown: ``shut_pend[w]`` is set in the cycle the operation is taken (T4 victim
  selection excludes the way from the next cycle); two cycles later the unit snapshots the
  MSHRs that install into way *w* and waits for their release; then it sweeps way *w* with
  clean-invalidate and finally sets ``off[w]`` and clears ``shut_pend[w]``. An off way is
  removed from ``way_live`` (ignored by lookups and victim selection).
- Way power-up: one init pass per set (tag write of an all-zero entry for way *w*), then
  ``off[w]`` is cleared.

``done_valid`` is registered one cycle after the cycle in which no work is left and no pass
is in T2 to D2, with ``did_write`` (a pass wrote a line back) and ``error``; ``req_ready``
rises in the next cycle. The bank is not idle while an operation is held.

The step unit adds the held operation (51 bits), the cursor, the re-issue queue (four sets
with their covered ways), the revisit list (set and way for each MSHR), the shutdown wait
mask, ``shut_pend`` and ``off``: about 200 flops in the smallest configuration.

Way lockdown and cache-as-RAM in the bank
-----------------------------------------

The bank implements :doc:`lockdown` as follows (the rules themselves are there):

- ``gib_lock_check`` (in ``gib_tag_pipe``) compares the T2 line address and, per way, the
  line rebuilt from the T2 tag RAM output and the set with the active windows and the fill
  window, registers the results into T3 and T4 (``car``, ``lfill``, ``win``) and adds no
  stage. ``op_t.car`` carries the window flag from T3 to D2.
- T3 (``gib_tag_hazard``): a lookup with ``car`` that misses without a pending MSHR takes
  ``ACT_CAR_FILL`` (a prefetch is dropped), with hit response room for what it may answer.
  A fetch and lock line step always sets ``blk`` and ``sset``.
- T4 (``gib_tag_exec``): the victim select's allowed ways are the ordinary set without the
  locked ways, the lockdown set (locked, on, no window line) for a lockdown fill or a fetch
  and lock, or the invalid locked ways on for ``ACT_CAR_FILL``, which becomes
  ``ACT_LOCK_ERR`` when none is free. ``ACT_CAR_FILL`` installs the tag valid and dirty and
  stages the zero line (write bytes merged) at D2; an atomic's or a tracking read's
  zero-fill replays the request (``WAIT_NONE``) without a response (the tracking read is
  then answered by its hit under a grant, :doc:`snoop`, Decisions at T3). Maintenance
  passes leave locked or window ways out of their covered ways by operation and
  ``mt_incl``; a fetch and lock step allocates an MSHR
  without target (request op ``OP_LOCK_FETCH``, set by T1 for every step pass, with the
  no-prefetch hint so its fill does not train) and reports ``again`` and ``fetch`` to the
  step unit, which waits for that MSHR's release and issues the step once more
  (``mt_fetched``).
- D2 (``gib_bank_post``): a zero-filled read answers data zero; ``ACT_LOCK_ERR`` answers
  ``SLVERR``, frees the write data buffer entry and sends the ``ERR_LOCK_NOWAY`` event; a
  pass with ``car`` is never sent back as a refetch (an uncorrectable word is poisoned and
  answered ``SLVERR`` as in a dirty line).
- ``gib_tag_event``: no prefetch event for a lookup with ``car``; a zero-fill and a no-way
  error are counted as a miss.

Bound checker ``gib_lock_chk`` (``dv/assert/bank/``) checks the allocation and writeback
rules in every bank and top-level test; ``bank_lock`` is the bank-level sanity test.

Snoop filter directory
----------------------

``gib_snp_dir`` (in ``gib_tag_pipe``, beside the tag array and the pseudo-LRU) holds the
snoop filter's directory (:doc:`snoop`, Directory): per set one word of ``num_ways`` entries
of ``cfg_dir_entry_w`` bits, {parity, unique, holders[*C* - 1:0]}, in a ``gib_ram_1r1w``
(main 256 x 96, smallest 64 x 12). The set is read at T1 with the tags (``ta_rd_en``), a T3
copy (``dir3``) feeds the decisions of ``gib_tag_hazard`` and a T4 copy (``dir4``) those of
``gib_tag_exec``; an update at T4 writes the whole word (the ways of ``upd_mask`` take their
new entries, the others keep ``dir4``). The forwarding is the pseudo-LRU's (Pseudo-LRU
above): an update in the read's cycle is kept one cycle and applied at T2, updates in the
two following cycles replace the copy on its way to T3 and T4, so ``dir4`` is exact. The T3
copy misses only an update made by the operation in T4 in the same cycle; every operation
that updates the directory sets ``sset``, so a younger same-set operation in T3 then replays
as a stale read and never acts on that copy. After reset a sweep writes every set to zero
(its ``init_busy`` joins the tag and PLRU sweeps); a maintenance initialisation pass (way
power-up) and every install (fill, full-line write, zero-fill) clear the entries of their
ways. An entry with odd parity reads as held by every enabled coherent port
(``cfg.regs.snoop.port_en``), not unique.

Directory writes at T4: a grant adds its requester (ReadShared: not unique) or makes it the
unique holder (ReadUnique, CleanUnique); a WriteBack from the unique holder clears the entry
(WriteClean keeps it); an Evict removes the requester (unique cleared when no holder is
left); an update pass removes its targets (a ReadClean target that answered IsShared or
Error stays, not unique); installs and maintenance invalidations clear. ``gib_snp_dir_chk``
compares every T4 copy with a flop shadow of every set.

Snoop unit
----------

``gib_snp_unit`` (in ``gib_bank``) has ``CFG.snp_entries`` entries in flops, each free,
snooping or granted, with its line, set, way, target ports, kind (ReadClean or
CleanInvalid), the replay entry of its trigger (when it has one), per target "flit sent"
and "response taken", the ports that stay holders, a dirty flag, a line buffer of 512 bits
and eight poison bits (enabled flops: few entries), a 16-bit timer and a timed-out flag.

- **Allocation** at T4 takes the lowest free entry (``al_avail`` and ``al_idx`` come from
  registers; only T4 allocates, and the update pass's T4, a RACK and a withdrawn grant free
  entries in use only, so they never meet). A lookup that needs a snoop (``ACT_SNOOP``, a
  refetch's back-invalidation among them), a tracking read hit (``grant``), a tracking read
  answered with an error (an error read entry, which locks neither line nor way), a miss
  whose victim is held (back-invalidation) and a maintenance pass that covers a held way
  allocate here. The trigger index is the replay entry the request holds or the one the
  replay queue gives it in the same cycle (``new_entry``).
- **Flits.** One output register, loaded when empty or taken, from the lowest entry with an
  unsent target and its lowest unsent port; held with a stable flit until ``ready``.
- **Responses** are taken every cycle (``ready`` high): ``SNP_RSP_SNOOP`` marks the target's
  response; DataTransfer with PassDirty writes the line and poison bits into the buffer and
  sets the dirty flag. ``SNP_RSP_RACK`` frees the lowest error read entry of its line and
  port, else the granted entry of them (:doc:`snoop`, Snoop and grant entries, Error read).
- **Withdrawn grant** (``gc_en``, ``gc_idx``, registered after D2): a tracking read hit that
  D2 sends back as a refetch frees its granted entry in the next cycle (its index carried in
  ``op_t.snp_idx`` from T4), with a ``wake`` pulse; no answer, so no RACK, follows for that
  grant.
- **Update pass.** An entry whose responses are all in offers its update pass to T1
  (``SRC_SNOOP``, taken after a fill and before the replay queue, so it is always admitted:
  the requests waiting for the entry are in the replay queue). T3 gives it ``ACT_SNP_UPD``
  (``blk``, ``sset``) without any hazard check; T4 reads the entry (way, targets, kept ports,
  dirty), writes the directory and, with dirty data, the tag's dirty bit from the forwarded
  set word (``e4_cur``, as a fill) and counts the line dirty; D2 stages the line from the
  buffer as a whole-line write with the poison bits (``st_poison`` of ``gib_data_array``:
  those words are stored poisoned). The entry is freed at that T4 (``wake`` pulse). The
  buffer is read at D2, two cycles later: an entry allocated again in between cannot have
  received a response yet (its first flit leaves one cycle after allocation and the response
  comes back through the crossbar and the port).
- **Line lock.** T3 compares its line with every entry in use (``lk_hit``): a lookup of that
  line waits with ``WAIT_SNP`` on the entry (a prefetch is dropped), a maintenance line step
  retries. ``lw_ways`` gives the ways of the entries in the T4 set: victim selection and
  maintenance never take them.
- **Timeout.** The timer starts when the entry's first flit is taken; after
  ``cfg.regs.snoop.timeout`` cycles (0: never) with a response missing the entry is marked
  timed out (``SNP_ERR_TIMEOUT``, and a ``wake`` pulse). A replayed request whose replay entry
  is the trigger of a timed-out entry is answered at T3 with ``ACT_RESP`` and ``snp_err``:
  SLVERR on every read response (data zero) or on its write done, nothing written. The entry
  keeps its line until every response is in. The trigger index is forgotten when that replay
  entry is freed.
- **Events** (``snp_stat_o``, registered): a flit taken; a shareable lookup that went ahead
  without a snoop (from T4); a back-invalidation begun (from T4); a dirty response; one
  error event a cycle from one pending slot per kind (CRRESP.Error, timeout, poison,
  directory parity as kind 3), lowest kind first.
- **Busy** while any entry is in use, a flit is held or an error event is pending: the bank
  is then not idle.

``gib_snp_unit_chk`` checks the flit handshake, that every flit and response names an
outstanding target of a snooping entry, that a RACK frees exactly one entry (an error read
of its line and port before their grant), that a withdrawn grant names a granted entry, that
an error read locks no line, that the update pass frees only a complete entry, and that no
two entries hold one line.

Snoop filter in the tag pipeline
--------------------------------

- **T1** (``gib_tag_select``): priority fill, update pass, replay, scrub or refetch,
  maintenance, new request, prefetch.
- **T3** (``gib_tag_hazard``), after the same-set, refetch-lock and atomic-lock checks, the
  exclusive-write, atomic-legality and victim-buffer checks: the trigger of a timed-out
  snoop is answered SLVERR; a line held by an entry waits (``WAIT_SNP``); then the table of
  Decisions at T3 (:doc:`snoop`) from ``line_req_t.coh`` (new requests and refetches only)
  and the hit way's directory entry: ``ACT_SNOOP`` with its targets and kind; WriteBack or
  WriteClean not from the unique holder, and every Evict, ``ACT_RESP`` (OKAY, write data
  entry freed at D2, nothing written; an Evict hit sets ``sset`` for its directory write); a
  tracking read hit is a read hit with ``grant`` and ``sset``; a tracking read miss is never
  served from a victim entry (it waits, ``WAIT_VB``), is answered ``ACT_RESP`` with the
  response of the failed fill it waited for (``fill_resp`` of the replayed pass: SLVERR or
  DECERR on each half, data zero), waits for a pending MSHR of its line (never merges),
  zero-fills in a cache-as-RAM window (``ACT_CAR_FILL``) or allocates (``ACT_ALLOC``).
- **T4** (``gib_tag_exec``): ``ACT_SNOOP`` takes an entry and replays ``WAIT_SNP`` on it, or
  ``WAIT_SNP_ANY``; a grant takes an entry (else ``WAIT_SNP_ANY``, the hit is withdrawn
  before its data read); a tracking read's allocation has no MSHR target and installs
  whatever its read-allocate hint, and the read replays ``WAIT_MSHR`` on it like an
  atomic's fetch; a tracking read's zero-fill installs the zero line and replays the read
  (``WAIT_NONE``) without an answer, like an atomic's. Victim selection leaves out the
  entries' ways and prefers ways with no holder; a miss or full-line write whose victim is
  held takes an entry for a CleanInvalid to its holders (``SNP_BACKINV``) and replays
  ``WAIT_SNP``. A maintenance pass whose covered ways include a held or entry-locked way does
  not act: it back-invalidates the lowest held unlocked one (if an entry is free) and is
  retried by the step unit; a fetch and lock whose victim is held does the same. An eager
  clean only takes an unheld, unlocked way. A grant's entry index goes with the read into
  ``op_t.snp_idx``, for D2.
- **Refetch** (:doc:`snoop`, Bank implementation, Refetch): ``frc3_q`` holds the way that T2
  took out of the hit ways; T3 reads its directory entry (``ACT_SNOOP`` with holders, after
  the line-lock check) and keeps the way (``rf_keep``) when it has holders or an entry holds
  the line and the tag read is not stale. T4 then has it in ``keep4_q`` instead of
  ``inv4_q``: it writes the way back valid and clean (``dirty_dec`` for a write's or an
  atomic's own dirty bit), names it in the back-invalidation's allocation and counts
  ``SNP_BACKINV``; the replay keeps ``SRC_REFETCH`` and sets ``snooped``, with which T2
  invalidates the way only while its line is clean. ``gib_tag_pipe_chk`` checks that a kept
  way is one, a refetch's, not also invalidated, and that its refetch replays or is
  answered.
- **Replay queue**: an entry written by a request that took a snoop entry keeps a flag
  (``snooped`` in the pass) so that its later pass is not counted as filtered. An entry of a
  tracking read waiting for the fill of its line (``wr_trk``: its fetch, or ``WAIT_MSHR`` on
  a pending MSHR found at T3) is marked with the fill's response when that fill's T4
  releases the MSHR with an error (``mshr_fail`` beside ``mshr_release``; for an entry
  written by a read that found the MSHR pending, the release of this or the previous cycle,
  as its T3 saw the MSHR valid one cycle before); the mark is kept while the entry replays
  again and leaves with the entry (``out_fresp``, into ``op_t.fill_resp`` at T1).
  ``WAIT_SNP`` clears on the entry's ``wake`` pulse (this cycle or the one before) or when
  the entry is not in use (an entry allocated in this cycle counts as in use);
  ``WAIT_SNP_ANY`` when an entry is free or freed.

Limitations
-----------

- A refetch waiting in the replay queue locks its line, not its set: a lookup of another
  line of the set may evict the line of a stale refetch (not yet invalidated) as a victim.
  A partial write's or an atomic's refetch has set that line's dirty bit at its own T4, so
  the line then goes to memory as a dirty victim with its uncorrectable word poisoned, over
  memory's good copy. A lookup of the locked line waits (``WAIT_REFETCH``) while the
  refetch waits.
- A read's refetch whose line a later partial write's own T4 made dirty (that write then
  found the same uncorrectable word and is a refetch too) takes no way at T2 (a refetch
  invalidates a dirty way only if it carries write data): if it is turned away, it comes
  back as a new request without having invalidated anything, and if it reaches the line
  before the write's refetch has invalidated it (that refetch stale or turned away in
  turn), it hits the line and its read is answered SLVERR for a word memory holds good.
- A refetch invalidation of a write's line and a dirty victim eviction in one pass
  decrement the dirty-line count once: the count may stay one high (``pwr.clean`` low),
  never low.
- An invalidate discards one dirty covered way per pass (issued again while one remains),
  not every dirty way of the set in one tag write, so that the dirty-line count moves by
  one a pass.
- A write error in the response of a victim entry that a line step waited for is not
  added to ``done.error`` (the victim buffer does not report the response to the unit); the
  memory interface still logs ``ERR_MEM_WRITE``.
- Only one operation is held (``STEPS`` = 1).
- The victim buffer's read of the output line RAM waits while a half is offered on
  ``rd_ret_o`` and not taken; under long port backpressure a writeback is delayed (fills
  never wait for the victim buffer).
- Snoop filter: see :doc:`snoop`, Bank implementation, for what the bank does not do (a
  tag parity invalidation of a held line, a maintenance pass spinning while it waits for a
  back-invalidation).
- A served read's pin keeps its victim entry from being allocated again after the write
  response until the hit read buffer has read the line; under long port backpressure a miss
  whose dirty victim needs that entry replays meanwhile (``WAIT_VB_ANY``; fills never wait).

Maintenance and atomics in the bank
-----------------------------------

Maintenance operations are taken by the bank's maintenance step unit (``gib_bank_maint``,
:doc:`maint`, Bank side); the atomics and exclusives unit is built in (:doc:`atomic`,
Integration with the bank).

Figures and how they are checked
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Figure
     - Checked by
   * - Read hit: six cycles from ``req_i.valid`` to its first half on ``rd_ret_o`` (the bank's
       share of at most ten cycles from AR handshake to first R beat)
     - ``bank_hit`` (bank testbench) and ``top_perf_hit_latency`` (top level, idle cache,
       against the ten-cycle target)
   * - One lookup a cycle; at most one data RAM access a cycle
     - ``gib_tag_pipe_chk`` (tag RAM port), ``gib_data_array_chk`` (one data RAM enabled,
       no read in a D3 write cycle)
   * - Fill through the pipeline to the MSHR release: T1 (in the arrival cycle, empty fill
       queue) to T4, four cycles (the figure of the miss-bandwidth budget in
       :doc:`architecture`)
     - ``bank_mshr``, ``bank_random`` and ``top_perf_miss_bw``
   * - No replay queue overflow; admission rule; oldest ready entry issued first
     - ``gib_replay_queue_chk`` (``a_new_needs_free``, ``a_issue_oldest``) and
       ``gib_tag_pipe_chk`` (``a_admission``)
   * - MSHR allocation one-hot, never twice for a line, demand reserve kept
     - ``gib_mshr_file_chk``
   * - Victim buffer occupancy within ``CFG.victims_per_bank``
     - ``gib_victim_buffer_chk``
   * - A served read takes a line that is in the RAM, and its entry is not allocated again
       before the line is read; at most ``SERVE_MAX`` pins an entry
     - ``gib_victim_buffer_chk`` (``a_pin_line``, ``a_alloc_unpinned``, ``a_pin_max``,
       ``a_unpin_pinned``), ``gib_bank_rsp_chk`` (``a_vb_via_ram``, ``a_vb_read_addr``)
   * - A served read: the written data, SLVERR on a poisoned victim word, no memory read and
       no wait for the write response; at the top level at most 12 cycles from AR to the
       first R beat while the victim is held and DRAM stays in self-refresh
     - ``bank_random``, ``bank_evict`` and ``bank_ecc`` (bank testbench reference);
       ``top_wbatch_serve`` (reference model, memory model's self-refresh counts)
   * - No prefetch or error event lost
     - ``gib_bank_evq_chk``
   * - A recount of the dirty-line count leaves no valid, dirty entry with good parity in
       the tag RAM; ``pwr.clean`` is never high while a live way holds such an entry
       (outside the tag sweep after reset); the set recorded for a step pass is the set of
       its T4 outcome
     - ``gib_bank_dirty_chk`` (``a_recount_no_dirty``, ``a_clean_no_dirty``),
       ``gib_bank_maint_chk`` (``a_res_set``)
   * - Write data buffer: an entry free for every flit with write data, no double
       allocation, no free of a free entry, credits held by the crossbar plus the credit
       in flight equal to the free entries
     - ``gib_bank_wdb_chk``
   * - A fill enters T1 only with room in the fill response buffer
     - ``gib_tag_pipe_chk`` (``a_fill_room``)
   * - A lookup that meets a refetch's set or line lock waits on ``WAIT_REFETCH`` (and only
       such a lookup); such an entry is woken exactly by a refetch from the scrub queue at T4
       or a freed locking entry (of the cycle before its write, for a new one), and never
       waits when no lock
       can end; the line lock lookup; a refetch at the scrub queue's head, and a ready
       locking entry, enter T1 within 8,192 cycles in which T1 may take them
     - ``gib_tag_pipe_chk`` (``a_rf_lock_waits``, ``a_rf_wait_cause``, ``a_rf_enters``),
       ``gib_replay_queue_chk`` (``a_rf_write_wake_only``, ``a_rf_write_wake_due``,
       ``a_rf_wake_only``, ``a_rf_wake_due``, ``a_rf_no_lock_wait``, ``a_line_lock``,
       ``a_rf_lock_entry_enters``); exercised by ``bank_ecc`` and ``top_refetch_fixed_ue``
   * - A write's bytes merge only into an MSHR that is held
     - ``gib_mshr_file_chk`` (``a_slot_write_valid``)
   * - Atomics (every operation, size and endianness; on a miss, behind a pending fill, behind
       a victim; mixed random traffic) and the exclusive monitor (arm, disarm, replacement,
       merge into a pending MSHR, failed fill)
     - ``bank_atomic`` and ``bank_excl`` against the testbench's reference; T1 idle in the
       atomic's write slot: ``gib_tag_pipe_chk`` (``a_blocked_idle``); the unit's own
       checkers (``dv/assert/atomic/``) in the top-level tests

The bound checkers are under ``dv/assert/bank/`` and run in every bank and top-level test.

Synthesized size
----------------

``make synth-unit UNIT=bank CONFIG=dramless_client`` (one bank, ASAP7, smallest
configuration; cells from the flow's ``synth_stat`` report, timing at both corners):

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Structure
     - Cells
     - Flops
     - Macros
   * - Line data in the queues and pipeline registers (before this structure)
     - 188,485
     -
     -
   * - Line buffers in RAMs; one tag RAM per way (2,496 bits each: flops)
     - 163,965
     - 32,045
     - 12
   * - As above, one tag RAM per bank (64 x 156 bits: one ``fakeram7_64x256``)
     - 117,729
     - 22,247
     - 13
   * - As above, hit read, fill response and victim lines in one output line RAM
       (10 x 520 bits: twelve ``fakeregfile_32x46``)
     - 88,170
     - 15,459
     - 25
   * - As above, with the RAM wrapper keeping only arrays of up to 511 bits in flops (more
       line RAMs on macros: 49 ``fakeregfile_32x46``, 9 ``fakeram7_64x256``, 4
       ``fakeram7_128x64``), the atomics unit's outputs tied off (no unit: the comparison
       point for the next row)
     - 52,886
     - 7,523
     - 62
   * - As above, with the atomics and exclusives unit; the structure described here
     - 71,521
     - 9,382
     - 62

Setup slack at the slow corner 110 ps with the atomics unit (234 ps without it), no setup or
hold violation at either corner. The atomics unit costs about 18,600 cells and 1,860 flops
(ALU line register, operand half line, lock and fetch entries, monitor); the unit budget of
60,000 cells is met without it and not with it. The line RAMs map onto the macros listed
above, which the smallest configuration's flow settings must list among its macros.
