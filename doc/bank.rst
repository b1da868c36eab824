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
       ``init_busy``) and the maintenance interface (not accepting operations yet).
   * - ``gib_bank_in``
     - Demand input queue and prefetch input queue (``CFG.bank_queue_depth`` each, fall
       through when empty) and the credit return to the request crossbar.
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
     - Tree pseudo-LRU state in flops and the partition-masked victim select.
   * - ``gib_replay_queue``
     - Requests that met a hazard, each with its wait condition.
   * - ``gib_data_array``
     - One single-port data RAM of 576 bits per way, SECDED decode and correction,
       merge and encode of a write.
   * - ``gib_bank_post``
     - D1 and D2: ECC outcome, responses, victim line, write staging, scrub queue.
   * - ``gib_mshr_file``
     - MSHRs with their target lists, the data slots (merge buffers) and the fill queue.
   * - ``gib_victim_buffer``
     - Dirty victims until their write response, probed by every lookup.
   * - ``gib_bank_rsp``
     - Hit read and hit write response buffers and the fill-response buffer.
   * - ``gib_bank_evt``, ``gib_bank_evq``
     - Prefetch and error event queues, registered performance pulses, dirty-line count.

The operation record ``gib_bank_pkg::op_t`` travels with each pass from T1 to D2: its
source (``src_e``: new request, prefetch, fill, scrub, refetch), the line request, the
replay entry it holds, the action decided at T3 (``act_e``) and its wait condition
(``wait_e``) if it replays, and the flags that later stages read.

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
       to invalidate if the line there is still clean.
   * - *k* + 2
     - T3
     - Hit way; MSHR and victim buffer lookups (combinational, same cycle); hazard
       checks; response buffer room; action.
   * - *k* + 3
     - T4
     - Replay queue line check; victim select; MSHR, data slot and victim buffer room;
       tag and PLRU writes; data RAM address of the one way to read (only that way's
       RAM is enabled).
   * - *k* + 4
     - D1
     - Data RAM output of the selected way; syndrome of the eight words registered.
   * - *k* + 5
     - D2
     - Correction; read response into the hit read buffer; write response into the hit
       write buffer; dirty victim line into the victim buffer; write staged.
   * - *k* + 6
     - out
     - ``rd_ret_o.valid`` with half 0 of a read hit from the hit read buffer; half 1 in
       *k* + 7 at the latest. D3: a staged write is written into the data RAM.

A read hit therefore takes six cycles from ``req_i.valid`` to the first half on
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

T1: input selection and admission
---------------------------------

Each cycle T1 takes at most one operation, in the priority order of :doc:`ordering`
(Pipeline input priority): a fill from the MSHR file's fill queue, a ready replay entry,
the scrub queue (a rewrite, or a refetch), a new demand request, a prefetch. Nothing
is taken while the tag sweep runs (``init_busy``) or in a tag write bubble.

**Admission.** A new request or a prefetch enters only while the replay queue has more
free entries than the operations in flight that may still need one (:doc:`ordering`,
Replay admission): the lookups without an entry in T2 to T4, the read hits in D1 and D2
(a read that finds an uncorrectable word in a clean line comes back as a refetch) and the
entries of the scrub queue. Every such operation may be replayed at its T4, so the queue
always has an entry for each of them and a replay never has to stall or drop a demand
request. A replayed request keeps its entry until it leaves the pipeline for good; fills
and scrub rewrites never need one. Since its entry is already counted, a refetch leaves
the scrub queue for T1 without a further check.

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
       the line is locked
     - replay, ready at once (``WAIT_NONE``): this pass read stale tags.
   * - exclusive write, atomic
     - ``ACT_RESP`` (answered without a write until the atomics and exclusives unit is
       built), or replay until the response buffers have room (``WAIT_RSP``).
   * - line in the victim buffer
     - replay until that entry's write response (``WAIT_VB``).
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
room. A read hit also needs room in the scrub queue by the same count, since it may leave a
scrub or a refetch at D2. A parity error or a refetch invalidation also sets ``blk`` and ``sset`` unless the
tag read is stale (then the pass replays and reads the set again).

The merge buffer is read at T3 for every fill and for every write that finds a pending
MSHR, before the decision, so that the read enable is not on the decision path; the data
is used at T4.

T4: order, victim and execution
-------------------------------

**Per-line order.** A lookup without a replay entry looks up the replay queue for a
waiting request to its line (the tail entry of the line). If there is one, it replays
behind it (``WAIT_ENTRY``) whatever T3 decided, so requests to one line leave the replay
queue in their arrival order (:doc:`ordering`, Per-line order through replay). A
prefetch is dropped instead.

**Victim select.** Allowed ways are the ways enabled by ``way_enable`` and powered,
not reserved by a pending fill of the set (each valid MSHR that installs reserves its
way in its set), and within the request's partition mask; only when the partition has no
enabled way (an all-zero mask, or every way of its mask disabled) is every enabled
unreserved way allowed. A miss whose partition's ways are all reserved replays. ``gib_plru`` picks the lowest allowed
invalid way, else walks the tree. An allocation finding no allowed way replays until an
MSHR is released (``WAIT_FILL``).

**Resources.** An allocation needs a free MSHR (a prefetch needs more free MSHRs than
``CFG.mshr_demand_reserve``), a free data slot and, for a dirty victim, a free victim
buffer entry; without one it replays (``WAIT_MSHR_ANY``, ``WAIT_VB_ANY``) and a
prefetch is dropped.

**Execution.** In the same cycle T4 writes the tags (invalidations; dirty bit of a write
hit; prefetched bit cleared on the first demand hit; the victim removed at allocation;
the new line of a full-line write or a fill, with its fill latency saturated to 8 bits),
updates the PLRU (MRU, or LRU for a prefetch fill with LRU insertion), sets the data RAM
read address (the hit way, or the dirty victim's way), allocates, merges into or releases
the MSHR, allocates the victim buffer entry, and writes or frees the replay entry. A read
miss with read-allocate clear allocates an MSHR that does not install (no victim).

Replay queue
------------

``CFG.replay_depth`` entries in flops (main 16, smallest 8). An entry is free, waiting,
ready or in flight. T4 writes a new entry or updates the entry the replayed request holds,
with its wait condition:

.. list-table:: Wait conditions (``gib_bank_pkg::wait_e``)
   :header-rows: 1
   :widths: 26 74

   * - Condition
     - The entry becomes ready when
   * - ``WAIT_NONE``
     - at once (same-set or lock hazard: retry).
   * - ``WAIT_MSHR``
     - MSHR ``wait_idx`` is released (in this or the previous cycle, or is already free).
   * - ``WAIT_MSHR_ANY``
     - an MSHR and a data slot are free.
   * - ``WAIT_VB``
     - victim entry ``wait_idx`` is freed by its write response.
   * - ``WAIT_VB_ANY``
     - a victim entry is free.
   * - ``WAIT_ENTRY``
     - replay entry ``wait_idx`` (the older request to the line) has left the queue.
   * - ``WAIT_RSP``
     - both hit response buffers have room.
   * - ``WAIT_FILL``
     - any MSHR is released (a way reservation ended), or none is valid.

The previous cycle's release pulses are kept, since a T3 check may have seen an MSHR or
victim entry valid one cycle before the T4 write. Ready entries re-enter T1 oldest first,
ahead of new requests (:doc:`ordering`, Hazards that send a request to the replay queue):
an age matrix of ``replay_depth`` x ``replay_depth`` bits records, for each entry, which
entries in use were written before it; a new entry is younger than every entry in use and
an entry keeps its age while it replays again. An entry in flight is freed at T4 when its
request goes ahead or rewritten when it replays again. The line of each entry that is the newest of its
line is marked tail, so a joining request finds exactly one predecessor.

Tag array
---------

One ``gib_ram_1p`` per way, ``CFG.sets_per_bank`` deep. Entry, from bit 0: tag, valid,
dirty, prefetched, fill latency (8 bits), even parity (:doc:`architecture`, RAM
inventory). All ways are read at T1 and written at T4 (one set, any ways, each with its
own entry). After reset a sweep writes the all-zero entry (invalid, good parity) to every
set, one set a cycle, while ``init_busy`` holds the pipeline; a way not powered or in
retention is never enabled.

Pseudo-LRU
----------

A tree of ``num_ways - 1`` bits per set in flops (main 256 x 15, smallest 64 x 3), read
and written at T4. Node *n* has children 2\ *n* + 1 and 2\ *n* + 2; the victim walk
follows the node bits but turns to the other child when the pointed subtree holds no
allowed way. MRU insertion points every node on the way's path away from it; LRU insertion
points them toward it.

Data array and ECC
------------------

One ``gib_ram_1p`` of 576 bits per way: eight (72, 64) SECDED codewords in word order.
Only the way selected at T4 is enabled. D1 registers the syndromes; D2 corrects the words
and reports, per word, correctable and uncorrectable. D2 then:

- for a read hit: pushes the line into the hit read buffer with SLVERR on each 128-bit
  granule that holds an uncorrectable word; a correctable word leaves a rewrite (scrub) in
  the scrub queue; an uncorrectable word in a clean line sends the read back through the
  scrub queue as a refetch (the way is invalidated at its T4 and the read misses) instead
  of answering; an uncorrectable word in a dirty line leaves a rewrite that poisons it;
- for a write hit: merges the bytes by strobe into the corrected line and stages the
  write; a partial write into an uncorrectable word answers SLVERR and leaves that word's
  bytes unchanged (also when the line was clean, where :doc:`errors` asks for a transparent
  refetch instead: a known issue, since the write has already marked the line dirty at its
  T4);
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
``CFG.mshr_secondaries`` merged targets (read or write, port, slot) and a byte mask of
merged write data. Write data lives in a data slot of a ``gib_ram_1r1w`` of
2 x ``mshrs_per_bank`` lines: a write merge reads the slot at T3 and writes the merged
bytes at T4 (a second write to the line replays on the set hazard meanwhile).

Miss requests leave in allocation order on ``miss_o`` with ``ARID`` = ``{bank, entry}``.
Following :doc:`interfaces` (Decision (time stamps)), the MSHR's issue stamp is ``now`` at
allocation (T4) and the access time it keeps for the fill's event is ``now`` at the
demand's T3 (the same time its own prefetch events carry). A fill is captured at once into
a four-entry fill queue and its entry marked filling (no target merges after that); the
fill latency is ``now`` at the fill's arrival minus the issue stamp, modulo 2^16. At the fill's T4 the line is installed (unless the
memory answered an error or the MSHR does not install), merged with the write bytes, the
targets are handed to the fill-response buffer with the merged line in the data slot,
and the MSHR is released. The data slot stays with the fill-response buffer until the last
target has been answered, so port backpressure never lengthens an MSHR's hold.

Victim buffer
-------------

``CFG.victims_per_bank`` entries (main 8, smallest 2). An entry is allocated at the miss's
T4 for a dirty victim, receives the corrected line and its poison bits at D2, is queued
for ``wb_o`` in arrival order (line data in a ``gib_ram_1r1w``, read into an output
register), and stays allocated, matching lookups at T3, until its write response returns
on ``wb_done_i`` whatever that response is (the memory interface logs a write error).
``vb_high_water`` is registered: occupancy at or above ``CFG.victim_high_water``. The
buffer drains independently of the pipeline, so a fill never waits for it.

Response buffers
----------------

``gib_bank_rsp`` holds a hit read buffer and a hit write buffer of four entries each,
filled at D2 with room reserved at T3, and a fill-response buffer of one descriptor per
data slot (so a fill never waits for room). ``rd_ret_o`` alternates whole lines (half 0
then half 1) between the hit read buffer and the fill drain; ``wr_done_o`` alternates
between the hit write buffer and the fill drain; an offered transfer stays until taken.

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
(:doc:`errors`, note 2): ``pwr.clean`` then stays low until reset, since the whole-bank
sweep that would recount the dirty lines is not built yet. ``pwr.idle`` is registered and high only with both input
queues, the pipeline, the post stages and scrub queue, the replay queue, the MSHRs, the
fill queue, the victim buffer, the response buffers and the event queues empty and the tag
sweep done.

Not built yet
-------------

The atomics and exclusives unit, the exclusive monitor, line and set locks and the
maintenance operations are not in the bank yet: an exclusive read is answered as a plain
read (OKAY), an exclusive write is not performed and answers OKAY, an atomic answers
SLVERR (on its read return too for AtomicLoad, AtomicSwap and AtomicCompare) without
writing, and ``maint_i.req_ready`` stays low.

Figures and how they are checked
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Figure
     - Checked by
   * - Read hit: six cycles from ``req_i.valid`` to half 0 on ``rd_ret_o`` (the bank's
       share of at most ten cycles from AR handshake to first R beat)
     - ``bank_hit`` (bank testbench) and ``top_perf_hit_latency`` (top level, idle cache,
       against the ten-cycle target)
   * - One lookup a cycle; at most one data RAM access a cycle
     - ``gib_tag_pipe_chk`` (tag RAM port), ``gib_data_array_chk`` (one data RAM enabled,
       no read in a D3 write cycle)
   * - Fill through the pipeline to the MSHR release: T1 to T4, four cycles after the
       fill queue (the figure of the miss-bandwidth budget in :doc:`architecture`)
     - ``bank_mshr``, ``bank_random`` and ``top_perf_miss_bw``
   * - No replay queue overflow; admission rule; oldest ready entry issued first
     - ``gib_replay_queue_chk`` (``a_new_needs_free``, ``a_issue_oldest``) and
       ``gib_tag_pipe_chk`` (``a_admission``)
   * - MSHR allocation one-hot, never twice for a line, demand reserve kept
     - ``gib_mshr_file_chk``
   * - Victim buffer occupancy within ``CFG.victims_per_bank``
     - ``gib_victim_buffer_chk``
   * - No prefetch or error event lost
     - ``gib_bank_evq_chk``

The bound checkers are under ``dv/assert/bank/`` and run in every bank and top-level test.
