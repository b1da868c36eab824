Ordering and hazards
====================

.. contents::
   :local:
   :depth: 1

This chapter lists the ordering and hazard rules of the cache. For each rule it states
what is guaranteed, the hazard the rule prevents and the unit that enforces it. The rules
together give the memory model seen by the requesters:

- Each line has one order of accesses: the order in which the accesses are performed at
  the line's home bank. Every read returns the value of the latest write to each byte in
  that order.
- A write is performed no later than its write response (B) is sent; a read or atomic
  that is accepted after a B was sent, from any port, is ordered after that write.
- AXI order per port and ID is kept as the AMBA AXI Protocol Specification requires
  (transaction ordering rules: same-ID reads and same-ID writes in order; no order
  between the read and write channels).

Per-ID order at the ports
-------------------------

**Rule.** Read data of transactions with the same ``ARID`` on one port is returned in AR
order; write responses with the same ``AWID`` are returned in AW order. Transactions with
different IDs may complete in any order. Each port keeps one ordering table per channel
with ``CFG.ids_tracked`` entries (ID, count of outstanding transactions, tail of the ID's
list); a new ID that finds its table full waits at the AR or AW channel (``s_arready`` or
``s_awready`` low) until an entry frees.

**Hazard.** Banks complete lines out of order (hits pass misses, banks differ in load),
so without the tables same-ID responses could leave in the wrong order.

**Enforced by** ``gib_port``: the read reorder buffer releases a burst's R beats only
when every older same-ID read burst has sent its last beat; B is released in the same
way.

Atomics use their ID on both channels
-------------------------------------

**Rule.** An atomic transaction's ``AWID`` is treated as in use on both the write and the
read channel from the AW handshake until its B (and, for AtomicLoad, AtomicSwap and
AtomicCompare, its R) has been sent. The port does not start an atomic while a read or
write with the same ID is outstanding, and accepts no read or write with that ID while the
atomic is outstanding (both wait at their address channel).

**Hazard.** The atomic's read data uses ``RID`` = ``AWID``; interleaved with a read of the
same ID it would break per-ID read order, and the AXI specification forbids the master to
reuse that ID meanwhile (AMBA AXI Protocol Specification, section A7.4, Atomic
transactions). The port checks it rather than trusting the master, so a faulty master
cannot corrupt another transaction's order.

**Enforced by** ``gib_port`` (both ordering tables hold an entry for the atomic).

R beats of one burst are never interleaved
------------------------------------------

**Rule.** Once the first R beat of a burst has been sent, the port sends the burst's
remaining beats before any beat of another burst. A burst starts when its first line has
returned; a later line of the same burst that has not returned yet causes a gap on R (no
other burst's beats fill it).

**Hazard.** AXI4 allows read data of different IDs to interleave, but many requesters (and
this specification) do not accept interleaving; per-ID order alone does not forbid it.

**Enforced by** ``gib_port`` (one R burst in progress at a time).

Read slots are allocated in AR order before a request leaves
------------------------------------------------------------

**Rule.** The port allocates one read slot per line, in AR order, before the line request
leaves the port; a line request is never sent without its slot. A burst longer than the
free slots sends its first lines and the rest as slots free; slots free in order as their
beats leave on R. Write slots are allocated in AW order the same way, one per line; a
write slot frees when the write done of its line returns (the burst's B is counted in its
write transaction entry, not in slots), so a write burst longer than the write slots
streams as its lines complete instead of waiting for slots that only its own B would free.

**Hazard.** If a return could find no slot, the port would have to refuse it; a refused
return would block the bank's output and, through the response crossbar, returns to other
ports, and could deadlock (the port waiting for an older line that sits behind the blocked
return). Allocation in AR order prevents a younger burst from taking every slot while an
older burst of the same ID, which the port must finish first, has none.

**Enforced by** ``gib_port``; the response crossbar relies on ``ready`` always high at the
ports (``gib_rd_ret_if``, ``gib_wr_done_if``).

A burst spanning lines is merged in order
-----------------------------------------

**Rule.** The lines of one burst may return from different banks in any order; the port
sends their beats in address (burst) order, and the B of a write burst is sent when every
line of it is done, with the worst response (DECERR over SLVERR over OKAY).

**Hazard.** Out-of-order line completion would otherwise reorder data within a burst.

**Enforced by** ``gib_port``.

Write data follows AW order
---------------------------

**Rule.** W beats belong to the oldest AW whose data is incomplete (AXI4 has no ``WID``).
A write line request leaves the port only when all W beats of its line have arrived.
Within one port, line requests leave in the order of the transactions' acceptance on
each channel.

**Hazard.** Misassigned W beats corrupt memory; a write flit sent before its last beat
would carry incomplete data.

**Enforced by** ``gib_port``.

Per-port, per-bank flit order through the crossbar
--------------------------------------------------

**Rule.** Flits from one port to one bank reach the bank in the order the port sent them,
and the bank's input queue keeps that order for demand flits. Flits of one port to
different banks may pass each other: a flit waiting for one bank (no request credit, a lost
arbitration) does not hold back the port's later flits to other banks while its per-port,
per-bank queue in the crossbar has room (:doc:`xbar`, Per-port bank queues). Nothing orders
flits of one port across banks: they are for different lines, whose order the port keeps
itself where AXI needs it (read data through the reorder buffer, B after every line of the
burst is done, an atomic's ID held on both channels).

**Hazard.** Two writes of one ID to one line, or a write and a later read of one line
after its B, must be performed in that order; a crossbar that reordered them would make
the older write overwrite the younger or let a read miss a completed write.

**Enforced by** ``gib_req_xbar`` (per port and bank, a first-in first-out queue; a bank
takes a port's flits from that queue while it holds any, and a new head flit for the bank
joins behind them; a flit with write data is not queued and leaves only while the queue is
empty) and ``gib_bank`` (first-in first-out input queue).

Per-line order through replay
-----------------------------

**Rule.** Requests to one line are performed in the order they reach the tag pipeline's
T3. A request that meets a hazard is put in the replay queue; a new request to a line that
already waits in the replay queue is put in the replay queue behind it, even if the new
request itself meets no hazard. Replayed requests to one line re-enter in their queue
order. A read or partial write that D2 sends back as a refetch (a clean line with an
uncorrectable word) is performed when the refetch goes ahead: a write that reached T3
after it and merged into the refetch's MSHR is performed first (an MSHR's writes are
ordered before its reads, Merging into an MSHR), which AXI allows, since it orders no read
against a write.

**Hazard.** Without it a younger read could pass an older write to the same line that was
waiting in the replay queue and return stale data, or a younger write could be performed
before an older one and be overwritten.

**Enforced by** ``gib_bank``: T4 compares the line address against every valid replay
queue entry (a parallel compare over at most ``CFG.replay_depth`` entries, 20 in the main
configuration) and sends a request whose line is found there to the replay queue behind the
newest entry of that line. A refetch (a
read or partial write sent back from D2 to re-read a clean line with an uncorrectable
word) is older than every request of its line in the queue, which its set lock turned
away: when it goes ahead at T4 it does not join behind them (:doc:`bank`, T4: order,
victim and execution).

Hazards that send a request to the replay queue
-----------------------------------------------

**Rule.** In T3 a demand request is replayed when:

- its line has a pending MSHR and it may not merge (MSHR full of secondaries, the request
  is an atomic, or the MSHR does not install the line and the request is a write);
- its line is in the victim buffer (until the entry's write response returns), unless the
  request is a read (not a tracking read of the snoop filter) that hits the line and the
  entry was written back by a clean, which
  keeps the line valid and clean with the same data (:doc:`maint`, Victim buffer): the
  read returns the cache's copy, which equals the copy on its way to memory; or a read that
  misses in the tags (not a tracking read of the snoop filter), which is answered from the
  entry's line (:doc:`bank`, Victim buffer, Served reads); writes, atomics and every other
  miss of the line still wait, so memory
  never sees a newer copy of the line before the older one and no memory read of it passes
  the writeback;
- its line is locked (by an atomic or a maintenance step), or its set is locked by a
  maintenance step;
- an older pass to the same set is still in T1 to T4 and will write a tag entry or reserve
  a victim way (allocation, fill, dirty-bit update, maintenance or atomic step, parity
  invalidation), so the younger pass would see stale tags;
- its line already waits in the replay queue (per-line order);
- it misses and no MSHR is free, no way of its partition is free of reservations, or its
  dirty victim finds the victim buffer full.

A replay entry records its cause (MSHR, victim entry, lock, set or resource) and becomes
eligible when that cause changes state, so a replayed request does not spin through the
pipeline. Eligible entries re-enter oldest first. A prefetch never replays: any of these
hazards drops it.

**Enforced by** ``gib_bank``.

Replay admission
----------------

**Rule.** The pipeline admits a new request (or a prefetch) only while the replay queue
has a free entry for every demand request in flight that may still be sent to the replay
queue, from T1 to the correction stage (a read that hits a clean line with an
uncorrectable word is sent back for re-fetch after its data has been decoded), plus the
new one. Replayed requests keep their entry until they leave the pipeline for good; fills
and maintenance or atomic steps never need one.

**Hazard.** A request that must be replayed when the replay queue is full could only
stall the pipeline (forbidden: nothing stalls the crossbar, and a stalled pipeline would
block fills) or be lost.

**Enforced by** ``gib_bank`` (an occupancy count of the replay queue and the pipeline).

Data RAM access and read-modify-write
-------------------------------------

**Rule.** The data RAM of a way sees at most one access a cycle. A pass reads it in T4
(the read of a hit, of a line to be merged, or of a dirty victim moving to the victim
buffer) and writes it in D3, three cycles later (a fill, a full-line write, or the merged
line of a read-modify-write). An operation that must read and then write a line (a
partial write hit, a scrub of a corrected word, a poison write) does both in one pass: T4
reads the line, D1 and D2 decode and correct it, D2 merges the bytes by strobe and
re-encodes the touched words, and D3 writes the whole line. A pass that writes a tag entry
or the data RAM sets a tag write bubble: T1 takes nothing in the next cycle, and that
empty slot is in T4 when the writing pass is in D3, so the D3 write never meets a T4 read.
While the pass is in T4 to D2, every younger request to the same set replays (same-set
hazard), so none can read the line before the write lands.

**Hazard.** The data RAM has one port and no write mask. Without the same-set hazard, a
younger request to the line could read the line before the older D3 write and return
stale data, or a younger partial write could merge into stale data and then overwrite the
older write's bytes (a lost update). Without the bubble, a T4 read and a D3 write would
compete for the one RAM port in a cycle.

**Enforced by** ``gib_bank``.

Pipeline input priority
-----------------------

**Rule.** Each cycle the tag pipeline takes one pass from, in order of priority: in an
atomic's write slot, the dirty step of an AtomicCompare; otherwise a fill; a snoop entry's
update pass; an eligible replay; the scrub queue (a scrub rewrite or a re-fetch); a
maintenance step pass (the tag initialisation sweep runs before any of them); a new demand
request from the input queue; a prefetch from the input queue.

**Hazard.** Fills have no ready and release MSHRs, on which every replayed miss waits;
replays before new requests keep per-line order and bound the replay queue; steps finish
locked operations and release their locks; prefetches last never delay a demand.

**Enforced by** ``gib_bank``. Fills arrive at most once per two cycles per bank at the
main configuration's master bandwidth, so lower priorities are not starved
(:doc:`bank`, T1: input selection and admission).

**Why no source a replay waits on is starved.** A replay waits on a fill (an MSHR or a
reserved way released: fills come first), a victim entry's write response or a free
victim entry (the memory interface, outside T1), a response buffer (drained by the
ports), an atomic's line lock (released by the atomics unit in its own stages), a
partition's bandwidth (a timer), a snoop entry (its update pass comes before the
replays), an older entry of its line (a replay itself) or a refetch (the scrub queue,
below the replays, or a refetch's entry in the replay queue). A request that meets a
refetch's set or line lock does not come back at once: it waits (``WAIT_REFETCH``) for a
refetch from the scrub queue at T4 or for T4 freeing a locking entry, the points where the
locks it can meet end or change. Each such event follows a scrub queue pop or an entry's
free, so it makes each waiting entry ready once and waiting entries cannot keep waking each
other (an entry may be woken by an event of another set; it then waits again at its next
T3). The replays that do come back ready at once, or soon, do so only while causes last
that do not depend on a refetch: a stale tag read (until the older pass leaves D2), full
response buffers (until the ports drain them), every allowed way reserved by a snoop entry
or an atomic with no MSHR valid (until that entry or atomic ends), the guards, the
cache-as-RAM zero-fill passes and a refetch that may not allocate behind another (one pass
each). So while a refetch waits in the scrub queue the ready replays run dry once those
causes end and the refetch enters; the scrub queue's refetches wait for nothing else. A
refetch's entry in the replay queue, and the requests behind its locks, follow: an entry
waiting on ``WAIT_REFETCH`` waits for a scrub queue refetch or for an entry's free (a
request that met a replayed refetch in T2 or T4 waits for that refetch's free); a locking
entry is stopped by older locking entries of its line only, not younger ones, besides the
ordinary causes; a refetch in T3 is stopped by a refetch of its set in T4 (ahead of it,
passing T4 that cycle), not by one in T2 behind it (if that one is of another line it
allocates nothing in that pass and, unless an L1 may hold its line, comes back at once as
an ordinary request, :doc:`bank`, T3 table); a request holding a line-locking entry is not
locked by a refetch of its own line in T2 or T4 (if that refetch holds an older entry, its
line lock stops the request instead). So no request waits for the free of an entry that
waits for it in turn, and of the refetches of a set the one furthest ahead in the pipeline
is never stopped by the others there.

Merging into an MSHR
--------------------

**Rule.** A read, exclusive read, write or exclusive write that misses on a line with a
pending MSHR merges as a secondary target when the MSHR has fewer than
``CFG.mshr_secondaries`` targets and installs the line. A merged write puts its bytes into
the MSHR's merge buffer by strobe; at the fill the merge buffer overlays the memory data,
the line is installed (dirty if any write merged) and every target is answered from the
merged line. The writes of one MSHR are thus ordered before its reads; an exclusive write
checks the monitor when it merges. A full-line write miss installs without reading memory:
it installs the tag at T4 of its own pass (choosing the victim way, whose dirty line is
read at T4 and moves to the victim buffer) and writes the whole line in D3 of that pass,
like a read-modify-write (Data RAM access and read-modify-write), without an MSHR and
without a miss request.
A read miss with ``read_alloc`` clear allocates an MSHR that returns the data without
installing it and reserves no way.

**Hazard.** Secondary misses would otherwise each read memory (wasting bandwidth) or be
answered before the data exists.

**Enforced by** ``gib_bank`` (MSHR file).

Victim way reserved at MSHR allocation
--------------------------------------

**Rule.** When a miss allocates an MSHR, T4 chooses its victim way by the pseudo-LRU
state among the ways allowed by the partition's mask, excluding ways that are shut down or
being shut down, ways reserved by another pending fill and locked lines. The victim's tag
entry is invalidated then; a dirty victim moves into the victim buffer then (a miss whose
dirty victim finds the buffer full replays instead of allocating).

**Hazard.** Choosing the way at fill time would make the fill wait for a victim-buffer
entry or a writeback (fills may never wait), and two pending fills of one set could choose
the same way, the second overwriting the first's line. Excluding ways being shut down
keeps a fill out of a way that is about to lose power.

**Enforced by** ``gib_bank``.

Fills never wait
----------------

**Rule.** The bank takes every fill in the cycle it is presented; the memory interface
holds ``m_rready`` high and accepts R beats every cycle, interleaved across IDs in any
order.

**Hazard.** A fill that waited would stall the master R channel for every bank; if the
bank it waited on needed a fill of another bank to progress (a replay behind a full
victim buffer, whose writebacks wait behind reads), the cache could deadlock.

**Enforced by** ``gib_bank`` (allocation-time victim, fill at top priority) and
``gib_mem_if``.

Victim buffer is probed until the write response
------------------------------------------------

**Rule.** A victim-buffer entry stays allocated, and every lookup compares its line
against it, until the memory's write response for it returns. A demand request to such a
line replays, except a read that misses in the tags, which is answered from the entry's line
without a memory read (the entry holds the newest copy); a prefetch is dropped.

**Hazard.** AXI gives no order between a master's read and write channels; a re-miss that
read DRAM before the writeback was written would return stale data.

A victim held by write-back batching (:doc:`wbatch`) is an allocated entry like any other:
it is compared by every lookup, a read of it is served from the buffer and leaves it held,
and a demand request that replays on it drains the batch (Read trigger), so the wait ends
with the next DRAM wake.

**Enforced by** ``gib_bank`` (victim-buffer compare in T3) and ``gib_mem_if`` (write
done only after ``BRESP``).

Writes over reads past high water
---------------------------------

**Rule.** The memory interface drives the AR channel and the AW/W channels from two
independent sides, each with its own choice of the next request among the banks; the slave
may take an AR and an AW in one cycle. The victim buffer drains independently of reads: a
writeback waits neither for a read's address, data or fill, and a slave that holds
``ARREADY`` low does not delay writebacks (nor does one that holds ``AWREADY`` or
``WREADY`` low delay new reads). Writes win over reads past high water: while any bank's
victim-buffer occupancy is at or above ``CFG.victim_high_water`` (``vb_high_water``) and the
write side has a writeback it has not handed to the slave, no new AR is loaded; an AR
already presented stays valid (AXI). :doc:`mem` (Address channels and the high-water rule)
gives the exact conditions.

**Hazard.** A steady read-miss stream would starve writebacks, the victim buffers would
fill, and every miss with a dirty victim would replay: a livelock of the write-back path
and a collapse of miss bandwidth.

**Enforced by** ``gib_mem_if`` with the banks' ``vb_high_water``.

Exclusive monitor rules
-----------------------

**Rule.** An exclusive write succeeds only if the monitor entry of its ``(port, ID)`` is
armed for its line when the write is performed or merged; check and write happen in one
pass of T3, under per-line order, so no other write to the line can come between them.
Any write that updates the line, and a maintenance invalidate of the line, disarms every
entry of the line (the writer's own kept by its own plain writes and atomics). One
``(port, ID)`` holds one reservation in the whole cache: an exclusive read that arms it in
one bank clears its entry in every other bank before any request accepted after the arm
reaches T3 there (:doc:`interfaces`, Decision (monitor)). A failed exclusive write writes
nothing. The port sends every exclusive that can
succeed as one line request, a FIXED exclusive of several beats included (its beats merged
into one write, or answered from one read), so the check and the write cover the whole
transaction (:doc:`port`, exclusives and FIXED bursts).

**Hazard.** A lost update: two masters' read-modify-write sequences on one location both
succeeding; or, with one request per beat of a FIXED exclusive write, a performed first beat
followed by failed later ones (the first disarms the line) under an OKAY response.

**Enforced by** ``gib_bank`` (atomics and exclusives unit) and ``gib_port`` (one line
request per exclusive).

Atomic line lock; atomics hold behind pending fills and victims
---------------------------------------------------------------

**Rule.** An atomic that hits takes the line lock in T3, reads the line, computes and
writes the result in a later step; until that write, every other request to the line
replays and the line cannot be chosen as a victim. An atomic to a line with a pending MSHR
does not merge: it replays until the fill has been written. An atomic to a line in the
victim buffer replays until the write response. An atomic that misses allocates an MSHR
without target data and waits in the replay queue; when the fill installs the line, the
line is locked for that atomic, which is the first request to the line to execute.

**Hazard.** Read, compute and write of an atomic must not be interleaved with another
write to the line; executing on a stale copy (the victim being written back, or the line
before its fill) would lose updates; without the lock at fill a stream of misses to the
set could evict the line before the atomic replays, indefinitely.

**Enforced by** ``gib_bank`` (atomics and exclusives unit and tag pipeline).

Maintenance ordering
--------------------

**Rule.** A maintenance step runs in the tag pipeline under the line lock (line scope) or
the set lock (set/way, sweep, way shutdown), at the "maintenance and atomic steps"
priority. A step on a line with a pending MSHR waits until the fill has been written and
then acts on the installed line (so a write merged into the MSHR is cleaned or, for
invalidate, discarded with it). A step on a set skips ways reserved by a pending fill
until that fill has been written, then processes them. An operation covers every write
whose B was sent before the operation was issued to the bank; writes accepted later may
leave the line dirty again. Clean and clean-invalidate move dirty lines into the victim
buffer; a bank operation's done is sent when the writebacks are queued, and the victim
buffer's probe keeps later accesses ordered after them. A clean or clean-invalidate command
completes only once those writebacks, and the victims that write-back batching held, have
had their write responses (:doc:`maint`, Engine timing).

**Hazard.** A range clean-invalidate that passed a line while a write was merging into its
pending MSHR would leave a dirty line inside the range after the operation completed.

**Enforced by** ``gib_bank`` and ``gib_maint`` (one operation per bank in flight).

Way shutdown
------------

**Rule.** A way shutdown first removes the way from victim selection in every bank, then
waits for every fill that had reserved it, then clean-invalidates the way in every set;
only then does the power controller remove the way's power. Power-up re-initialises the
way's tags before it is allowed into victim selection.

**Hazard.** A fill (including a prefetch fill) landing in the way after its sweep would
leave a valid, possibly dirty line in a way that then loses power.

**Enforced by** ``gib_bank``, ``gib_maint`` and ``gib_pwr``.

Quiesce
-------

**Rule.** On ``qreqn`` low the controller holds AR and AW acceptance at every port, waits
until every port is not busy and every bank is idle (no pending fill, no victim entry
awaiting its write response), runs the clean sweep when ``q_clean_first`` asks for it and
some bank is not clean, waits for idle again, and only then lowers ``qacceptn``.

Victims held by write-back batching are drained first: the sequencer's ``wb_flush`` forces
the memory interface's batch state out of ``HOLD`` for the whole quiesce (:doc:`wbatch`,
Quiesce).

**Hazard.** Accepting while a fill or a writeback is in flight would let the SoC stop the
clock or remove power with data in flight (a dirty eviction lost, a fill never written).

**Enforced by** ``gib_pwr`` with the banks' ``idle`` and ``clean``.

Initialisation sweep
--------------------

**Rule.** After reset and after a way power-up the bank writes every tag entry of the
affected ways as invalid with correct parity; the ports hold AR and AW acceptance while
any bank's ``init_busy`` is high (after reset) and the bank allocates into a powered-up
way only after its sweep.

**Hazard.** Tag RAM contents are random after power-up; a lookup could hit on garbage.

**Enforced by** ``gib_bank`` and ``gib_pwr`` (port hold).
