Maintenance engine
==================

.. contents::
   :local:
   :depth: 2

This chapter is the specification of the maintenance engine ``gib_maint_engine``
(``rtl/maint/``) and of the part of every bank that executes maintenance operations (the
bank's maintenance step unit, built into ``gib_bank`` from this chapter). The engine takes one
command at a time from the register block (:doc:`registers`, Maintenance), splits it into
operations on one ``gib_maint_if`` per bank (:doc:`interfaces`, Maintenance), collects their
completions and reports one completion to the register block. It also runs the whole-cache
clean that the power and quiesce controller asks for on a quiesce (:doc:`power`, Handshakes
with the maintenance engine) and sequences way shutdown and way power-up with the
controller's way power.

**Decision (engine choices).** This chapter fixes the following, which the other chapters
leave open or state differently:

- The module is named ``gib_maint_engine`` (the proposed boundary of :doc:`interfaces` calls
  it ``gib_maint``). Its port list (Ports) adds to that boundary the maintenance hold and
  busy of :doc:`power` and one input, ``way_pwr_on``, the way power enables as the banks
  receive them, which the engine waits for before a power-up sweep.
- ``gib_maint_if`` and ``gib_pkg::maint_req_t`` are used unchanged. The engine has a
  parameter ``STEPS`` (operations in flight per bank, default 1): with 1 it keeps the
  interface's rule that a bank takes a new operation only after the previous one's done.
  A bank that supports more line steps in flight (Bank side, Several line steps in flight)
  may be connected with a larger value; completions are then counted, not matched.
- ``done.error`` of a bank operation means: an uncorrectable data word was met in a line the
  operation read, or a victim buffer entry that a line step waited for was answered with a
  write error (Bank side, Line step). Write responses of the writebacks that the operation
  itself started arrive after its done and are reported only through ``ERR_MEM_WRITE``
  (:doc:`registers`, ``MAINT_STATUS``).
- **Decision (a clean completes with its data in memory).** A clean or clean-invalidate
  covers every write answered before it (Coverage, below), and software relies on that data
  being in memory once the command is ``DONE`` (the quiesce and reset rules of
  :doc:`wbatch`). Two things stood between the two: the writebacks the command started are
  queued in the victim buffers when the banks complete, and the victims of earlier
  evictions that write-back batching holds (:doc:`wbatch`, Batching) are sent only on a
  drain trigger. So while a clean or clean-invalidate command runs (range, set and way,
  whole cache, and the quiesce clean) the engine raises ``wb_drain``, a Forced trigger of
  the batch state that sends the held victims and keeps new ones from being held, and its
  completion (``done``, or ``q_clean_done``) waits until every victim entry that is in use
  when the banks have finished has had its write response (Engine timing). A way shutdown
  (whose lines leave the way and whose writebacks stay probed in the victim buffer) and an
  invalidate keep the completion of the banks.
- A way shutdown of a way that is already off, and a power-up of a way that is not off,
  complete at once with no bank operation (``ERROR`` = 0). A shutdown that would leave no
  way on (every other way of the configuration already off) is refused: it completes at once
  with ``ERROR`` = 1 and changes nothing.
- The tag sweep of a way power-up runs beside traffic; it does not raise
  ``pwr.init_busy`` (which holds every port), since the way stays off, and so ignored by
  lookups and by victim selection, until its sweep has completed.
- A line step on a line that sits in the victim buffer waits for that entry's write
  response, then looks the line up again. While a clean (line kept valid) sits in the victim
  buffer, read hits to the line go ahead; writes, atomics and exclusive writes to it wait
  for the write response as for any victim entry (Bank side, Victim buffer).
- A sweep or a set step that meets a way reserved by a pending fill skips it and revisits
  it after that fill (Bank side, Revisits), instead of waiting at the set.

Commands and their operations
-----------------------------

A command is ``cmd_op`` (``gib_pkg::maint_op_e``) and ``cmd_kind`` (the ``KIND`` encoding of
:doc:`registers`, ``MAINT_CMD``: ``gib_regs_pkg::maint_kind_e``). The engine turns it into
bank operations (``maint_req_t``) as follows; *NB* = ``CFG.num_banks``, *BB* = log2(*NB*).

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - ``cmd_kind``
     - Bank operations
     - Notes
   * - 0 address range
     - ``MSCOPE_LINE`` with ``op`` = ``cmd_op`` for every line *a* with ``cmd_first`` <=
       *a* <= ``cmd_last``, sent to its home bank ``gib_pkg::bank_of(a)``.
     - All banks walk their own lines in parallel (Range split). An empty range
       (``cmd_last`` < ``cmd_first``) completes with no operation.
   * - 1 set and way
     - One ``MSCOPE_SET_WAY`` (``op``, ``set`` = ``cmd_set``, ``way`` = ``cmd_way``) to bank
       ``cmd_bank``.
     - The other banks have nothing to do.
   * - 2 whole cache
     - One ``MSCOPE_BANK_SWEEP`` with ``op`` = ``cmd_op`` to every bank.
     - Every set and way of the bank.
   * - 3 way shutdown
     - One ``MSCOPE_WAY_SHUTDOWN`` (``way`` = ``cmd_way``, ``op`` =
       ``MOP_CLEAN_INVALIDATE``) to every bank.
     - ``cmd_op`` is ignored. ``way_off[way]`` is set when every bank has completed.
   * - 4 way power-up
     - One ``MSCOPE_WAY_POWERUP`` (``way`` = ``cmd_way``) to every bank, after the way's
       power is on.
     - ``way_off[way]`` is cleared when the command starts (Way power).
   * - quiesce clean
     - One ``MSCOPE_BANK_SWEEP`` with ``MOP_CLEAN`` to every bank.
     - Started by ``q_clean_req``, not by the register block (Quiesce clean).

Unused fields of ``maint_req_t`` are zero: ``line_addr`` except for ``MSCOPE_LINE``, ``set``
except for ``MSCOPE_SET_WAY``, ``way`` for ``MSCOPE_LINE`` and ``MSCOPE_BANK_SWEEP``.

**Way lockdown** (:doc:`lockdown`, Maintenance). Every operation carries the command's
``INCL_LOCKED`` flag (``maint_req_t.incl_locked``; 0 for the quiesce clean); the banks leave
locked and window lines out by the rules there and report ``maint_done_t.locked``, which the
engine ORs over the command like ``error`` into ``done_locked``. ``cmd_op`` =
``MOP_FETCH_LOCK`` with ``cmd_kind`` = 0 walks the range like any range command, one
``MSCOPE_LINE`` step per line. A way shutdown of a locked way, or one that would leave no
way on and unlocked, is refused at ``DECODE`` like the shutdown of the last way:
``done_error`` = 1 and ``done_locked`` = 1, no bank operation.

Meaning of the operations on one line (the same for every scope):

- **Clean** (``MOP_CLEAN``): a valid dirty line is written back through the victim buffer and
  stays valid and clean in its way; a clean or invalid line is left as it is.
- **Invalidate** (``MOP_INVALIDATE``): a valid line is made invalid. **A dirty line is
  discarded: its data is lost and nothing is written back.** No data is read, so an
  uncorrectable word in a discarded line is neither met nor reported.
- **Clean-invalidate** (``MOP_CLEAN_INVALIDATE``): a dirty line is written back through the
  victim buffer and made invalid; a clean line is made invalid.

A written-back line carries the corrected data; each word that is uncorrectable is sent with
its ``WUSER`` poison bit set (the victim buffer path of :doc:`bank`, Data array and ECC), is
logged as ``ERR_ECC_UNCORR_VICT`` and sets ``done.error``.

Coverage: an operation covers every write whose B response was sent before the bank took the
operation (:doc:`ordering`, Maintenance ordering). A line step also covers writes merged into
a pending MSHR of its line when it is taken (they complete into the line first). Writes that
the cache accepts later may leave lines dirty again. A clean or clean-invalidate command
reports ``DONE`` only once the data of every covered write is in memory: every writeback it
started and every victim that write-back batching held when it ran has had its write
response (Decision (a clean completes with its data in memory)).

Range split
-----------

The bank hash XOR-folds the line address (:doc:`architecture`, bank hash): for a line *a*
write *g* = *a*\ [33:*BB*] (its *group*, the *NB* consecutive lines that differ only in the
bank bits) and *l* = *a*\ [*BB*-1:0]; then ``bank_of(a)`` = *l* XOR *f(g)*, where *f(g)* =
``bank_of({g, BB'b0})`` is the XOR of the *BB*-bit slices of *g*. Every group therefore holds
exactly one line of each bank, and bank *b*'s line in group *g* is
``{g, b XOR f(g)}``.

Each bank's sequencer walks the groups from *g_first* = ``cmd_first[33:BB]`` to *g_last* =
``cmd_last[33:BB]``, one group a cycle, with a (34 - *BB*)-bit incrementer and an equality
compare against *g_last*; no divide, modulo or magnitude compare is needed. In the group it
forms its line ``{g, b XOR f(g)}`` and issues it unless the line lies outside the range,
which can happen only in the first and last group: in group *g_first* the line is skipped if
its low bits are below ``cmd_first[BB-1:0]``, in group *g_last* if they are above
``cmd_last[BB-1:0]``. The one magnitude compare of the command, ``cmd_last`` <
``cmd_first`` (34 bits), is computed once, in its own cycle (Engine timing).

Every line of the range is sent exactly once, to its home bank, and no line outside it is
sent. The banks walk in parallel; a bank's walk runs one group ahead of its issue, so the walk
never limits the rate at which the bank takes steps. A bank gets at most one line per group
that the range touches, so a range of *n* lines gives each bank at most ceil(*n*/*NB*) + 1
lines, and a walk of *G* groups takes *G* cycles of the walker. The engine needs ``CFG.num_banks``
>= 2 (checked at elaboration; both shipped configurations have it).

Engine timing
-------------

States of the command controller (``gib_maint_engine``): ``IDLE``, ``DECODE``, ``PWR_WAIT``,
``RUN``, ``WB_WAIT``, ``FINISH``, ``QDONE``. With the command taken in cycle *c*
(``cmd_valid`` and ``cmd_ready`` high):

- *c*: the command's fields are registered (they are stable while ``cmd_valid`` is high, and
  the engine keeps its own copy, so the register block may drop them after *c*).
- *c* + 1 (``DECODE``): the empty-range compare, the way checks of shutdown and power-up, the
  banks given work and the single operation are computed and registered. A power-up clears
  ``way_off[way]`` at the end of this cycle. A reserved ``KIND`` (refused by the register
  block, so never expected) completes at once with ``ERROR`` = 1.
- *c* + 2: the start pulse reaches every sequencer that has work (``RUN``). A single
  operation (set and way, whole cache, way shutdown, power-up) is presented (``req_valid``)
  from *c* + 3, the first line of a range from *c* + 4 (the walker's first group is in its
  register in *c* + 3). A power-up stays in ``PWR_WAIT`` from *c* + 2 until
  ``way_pwr_on[way]`` has been high for ``PWRUP_SETTLE`` consecutive cycles (default 2, legal
  1 to 255), then sends the start pulse.
- A completion (``done_valid``) from bank *b* in cycle *d* lets sequencer *b* present its
  next step in *d* + 1 (with ``STEPS`` = 1; with more, steps follow each other while fewer
  than ``STEPS`` are outstanding). The walker offers the next line in the same cycle, so a
  bank that completes every step in the cycle after it takes it runs a range at one line
  every two cycles.
- A sequencer finishes two cycles after its last completion (its outstanding count is zero
  in *d* + 1, its run flag falls in *d* + 2). The cycle after every sequencer has finished
  the engine is in ``FINISH``: ``done`` is high for that one cycle (*d* + 3 after the last
  completion of the slowest bank) with ``done_error`` and ``done_write``, the OR over every
  completion of the command from the banks it started; ``busy`` falls after it and
  ``cmd_ready`` rises in the next cycle. A shutdown sets ``way_off[way]`` in the edge at
  which ``done`` rises. A command with no bank operation goes from ``DECODE`` to
  ``FINISH`` (``done`` in *c* + 2).
- A clean or clean-invalidate (not a way shutdown) goes from ``RUN`` to ``WB_WAIT`` instead
  when a victim entry of some bank was in use in the cycle before (the engine registers
  every bank's ``vb_in_use``, so its copy is one cycle old): it records those entries and
  leaves ``WB_WAIT`` (to ``FINISH``, or ``QDONE`` for the quiesce clean) in the first cycle
  in which each recorded entry has been seen free, that is after its write response.
  ``done`` then comes three cycles after the last of those write responses reaches its bank.
  Entries allocated later are not recorded, so the wait ends even while demand evictions
  keep the buffers busy: it is at most the write-response time of every entry once. With
  empty victim buffers ``done`` comes at *d* + 3 as above. ``wb_drain`` (register) is high
  from the first ``RUN`` cycle of such a command to its last ``RUN`` or ``WB_WAIT`` cycle.

``busy`` is high from *c* + 1 to the ``done`` cycle included (``WB_WAIT`` too), and through a
quiesce clean.
``cmd_ready`` is high only in ``IDLE`` with ``maint_hold`` low and ``q_clean_req`` low.

Completion, error and lines written back
----------------------------------------

Each sequencer ORs ``done.error`` and ``done.did_write`` of every completion it receives
during the command; ``done_error`` and ``done_write`` are the OR of all sequencers. They go
to the register block as ``maint_done_error`` and ``maint_done_write``, with ``maint_done`` =
``done`` (:doc:`registers`, ``MAINT_STATUS``: ``ERROR``, ``WROTE``). A refused shutdown
reports ``done_error`` = 1, ``done_write`` = 0.

Way power
---------

The engine keeps ``way_off`` (one register per way, reset 0), which goes to the power
controller and to the register block (``maint_way_off``, shown in ``WAY_POWER.WAY_OFF``).
The controller drives ``way_power_en[w]`` = ``way_enable[w]`` OR NOT ``way_off[w]``
(:doc:`power`, Way power).

**Shutdown of way** *w*: every bank stops allocating into *w*, waits for every fill that
reserved *w* (prefetch fills included), clean-invalidates *w* in every set, marks *w* off
(ignored by lookups) and completes (Bank side, Way shutdown). When every bank has completed,
the engine sets ``way_off[w]``. The way's data RAMs lose power when ``way_off[w]`` is set and
``way_enable[w]`` is clear: software issues the shutdown, waits for ``DONE``, then clears
``way_enable[w]`` (if it cleared it before, power drops with ``way_off[w]``, which is also
safe: the way is empty and off by then).

**Power-up of way** *w*: the engine clears ``way_off[w]`` at the end of ``DECODE``; the
controller raises ``way_power_en[w]`` (registered) in the next cycle and the RAM wrappers
follow one cycle later. The engine waits until ``way_pwr_on[w]`` (the controller's
``way_power_en`` as the banks receive it) has been high for ``PWRUP_SETTLE`` cycles, then
sends ``MSCOPE_WAY_POWERUP`` to every bank: each bank sweeps the way's tag entries to invalid
beside traffic, then marks the way on. Software sets ``way_enable[w]`` before or after the
power-up; the way is allocated into only when it is on in the bank and enabled.

**Ways, enables and partitions.** In every bank the allocatable ways are *A* = (ways on) AND
``way_enable`` AND NOT (ways with a shutdown in progress). A miss of partition *p* chooses
among ``part_way_mask[p]`` AND *A*; when that is empty (all of the partition's ways off,
shutting down or disabled, or an all-zero mask) it chooses among every way of *A*, the rule
that :doc:`registers` gives for an all-zero mask.
**Decision (every way disabled).** When *A* itself is empty (software cleared every
``way_enable`` bit of the ways that are on) the bank takes *A* = (ways on) AND NOT (shutting
down) instead, with the same partition rule: ``part_way_mask[p]`` AND *A* first, every way of
*A* when that is empty. A miss then always finds a way (the engine's refusal of the last
way's shutdown keeps that set non-empty); a replay until software sets a ``way_enable`` bit
would hang the request. The ways reserved by pending fills and by the atomics unit are
excluded afterwards, as always (:doc:`bank`, Victim select).

Quiesce clean
-------------

``q_clean_req`` and ``q_clean_done`` are the four-phase handshake of :doc:`power`. The engine
takes ``q_clean_req`` in ``IDLE`` (after any software command it had already taken has
completed), runs one ``MSCOPE_BANK_SWEEP`` with ``MOP_CLEAN`` per bank, and in ``QDONE``
raises ``q_clean_done`` when every bank has completed and the write responses of the victim
entries in use then have returned (Engine timing); it holds it until ``q_clean_req`` is
low, then lowers it and returns to ``IDLE``. The clean does not pulse ``done`` (the register
block sees no command). ``maint_hold`` blocks only software commands. The controller itself
waits for every bank to be idle again, which includes the write responses of the writebacks.

Throughput
----------

- **Whole-cache clean of a clean cache**: one set per cycle per bank, all banks in parallel:
  ``CFG.sets_per_bank`` cycles plus the pipeline (about 8 cycles) when no demand request
  competes (main 256 sets, smallest 64). A set step reads every way of the set in one pass and
  writes no tag when no covered way is dirty, so it takes no tag write bubble. An invalidate
  or clean-invalidate sweep writes a tag in every set that holds a valid line: two cycles a
  set.
- **Whole-cache clean of a dirty cache**: each dirty line is one pass with a tag write (two
  tag pipeline slots) and one master write burst. The bound is the master write bandwidth,
  one line per ``cfg_mem_beats`` cycles for the whole cache: main 2 cycles a line (32 bytes a
  cycle), smallest 8 cycles a line (8 bytes a cycle), provided the victim buffers do not
  fill: a victim entry is held until its write response, so the rate is also at most
  (*NB* x ``CFG.victims_per_bank``) / (write response latency) lines a cycle (main: 32
  entries, which sustain the master's 0.5 line a cycle while write responses return within
  64 cycles; smallest: 4 entries, 0.125 line a cycle within 32 cycles). Time: about
  max(``sets_per_bank``, dirty lines x ``cfg_mem_beats``) cycles.
- **Address range**: with ``STEPS`` = 1 each bank runs one line step per (step latency + 1)
  cycles: a line that needs no writeback completes 6 cycles after the bank takes it (T1 to
  T4, then ``done_valid``), so about one line per 7 cycles per bank, all banks in parallel
  (main about 0.57 line a cycle, smallest 0.29; a range of a clean 1 MiB takes about 29,000
  cycles). Dirty lines are then bounded by the master write bandwidth as above. With a bank
  that supports ``STEPS`` = 4 line steps in flight, one line a cycle per bank. A range is
  walked line by line whatever its length; for a range larger than the cache the whole-cache
  command is faster.
- Demand traffic keeps at least every other tag pipeline slot while a maintenance step
  competes with it (Bank side, Pipeline entry).

Ports
-----

``gib_maint_engine #(parameter string CONFIG = "datacenter_nvme", parameter gib_pkg::cfg_t
CFG = gib_pkg::cfg_by_name(CONFIG), parameter int unsigned STEPS = 1, parameter int unsigned
PWRUP_SETTLE = 2)``:

.. code-block:: text

   clk, rst_n                                   // clk: free-running (not a bank's gated clock)
   gib_maint_if.engine  maint_o [CFG.num_banks] // one per bank
   // command from the register block (stable while cmd_valid is high)
   input  logic                          cmd_valid
   output logic                          cmd_ready
   input  gib_pkg::maint_op_e            cmd_op
   input  logic [2:0]                    cmd_kind    // gib_regs_pkg::maint_kind_e encoding
   input  logic [gib_pkg::LINE_ADDR_W-1:0] cmd_first // range: first line
   input  logic [gib_pkg::LINE_ADDR_W-1:0] cmd_last  // range: last line (inclusive)
   input  logic [gib_pkg::BANK_IDX_W-1:0]  cmd_bank  // set/way
   input  logic [gib_pkg::SET_IDX_W-1:0]   cmd_set   // set/way
   input  logic [gib_pkg::WAY_IDX_W-1:0]   cmd_way   // set/way, way shutdown, power-up
   input  logic                          cmd_incl // act on locked lines (lockdown)
   input  logic [gib_pkg::MAX_WAYS-1:0]  lock_ways   // lock mask (cfg.regs.lock.ways)
   // completion to the register block
   output logic                          done        // pulse: complete in every bank
   output logic                          done_error  // with done
   output logic                          done_write  // with done
   output logic                          done_locked // with done: a locked line was left
   output logic                          busy        // command or quiesce clean running
   // power and quiesce controller
   input  logic                          maint_hold  // no new software command
   input  logic                          q_clean_req // four-phase
   output logic                          q_clean_done
   output logic [gib_pkg::MAX_WAYS-1:0]  way_off     // shutdown complete in every bank
   input  logic [gib_pkg::MAX_WAYS-1:0]  way_pwr_on  // way_power_en as the banks see it
   // victim buffers and write-back batching
   input  logic [NB*MAX_VICTIMS-1:0]     vb_valid    // bank b's entries in use at b*MAX_VICTIMS
   output logic                          wb_drain    // a clean runs: drain held victims

Every output is a register. ``cmd_ready`` is a register output as well (IDLE and not held
are registered state; ``maint_hold`` and ``q_clean_req`` are register outputs of the
controller and are ANDed in, one gate).

Integration plan (top level)
----------------------------

``gib_l2c_top`` instantiates one ``gib_maint_engine #(.CONFIG(CONFIG), .CFG(CFG))`` on the
free-running ``clk`` and connects:

- ``maint_o[b]`` = the ``gib_maint_if`` instance ``maint[b]`` that already reaches bank *b*
  (``maint_i``) and the power controller (``maint``, monitor: a presented operation wakes the
  bank's clock gate).
- From the register block: ``cmd_valid`` = ``maint_cmd_valid``, ``maint_cmd_ready`` =
  ``cmd_ready``, ``cmd_op``/``cmd_kind``/``cmd_first``/``cmd_last``/``cmd_bank``/``cmd_set``/
  ``cmd_way`` = ``maint_cmd_op``/``maint_cmd_kind``/``maint_cmd_first``/``maint_cmd_last``/
  ``maint_cmd_bank``/``maint_cmd_set``/``maint_cmd_way``; to it ``maint_done`` = ``done``,
  ``maint_done_error`` = ``done_error``, ``maint_done_write`` = ``done_write``,
  ``maint_way_off`` = ``way_off``.
- ``vb_valid`` = every bank's ``vb_in_use`` (its victim entries allocated, until their write
  response); ``wb_drain`` to the memory interface's ``maint_drain`` (:doc:`wbatch`, Batching,
  Forced trigger). An unconnected ``vb_valid`` (a unit testbench without banks) is 0.
- With the power controller: ``maint_hold`` from it; ``maint_busy`` = ``busy``;
  ``q_clean_req`` from it; ``q_clean_done`` to it; ``way_off`` to it; ``way_pwr_on`` =
  ``pwr_bank[0].way_power_en`` (the same value goes to every bank).
- Bind ``gib_maint_engine_chk`` (``dv/assert/maint/``) to the engine; it also checks every
  ``gib_maint_if``.

All of this is wired: the engine, the banks' maintenance step units and the power
controller's hold, quiesce clean and way power are connected in ``gib_l2c_top``; no
maintenance signal is tied to a fixed value.

Bank side
---------

This section is what ``gib_bank`` must do; it is built into the bank from it. Names of
stages, hazards and wait conditions are those of :doc:`bank`.

Step unit and handshake
~~~~~~~~~~~~~~~~~~~~~~~

A maintenance step unit in the bank holds the operation taken on ``maint_i``:
``req_ready`` = no operation held (registered). From the cycle after it takes an operation
the unit issues tag pipeline passes for it (steps), collects ``error`` and ``did_write``, and
pulses ``done_valid`` (registered, one cycle) when the operation is complete: its last pass
has left D2, so every line it touched is in its final state and every writeback it started
is in the victim buffer. It raises ``req_ready`` again in the cycle after ``done_valid``. The
bank is not ``idle`` (``pwr.idle``) while it holds an operation.

Pipeline entry
~~~~~~~~~~~~~~

Step passes enter T1 at the "maintenance and atomic steps" priority of :doc:`ordering`
(Pipeline input priority): after a fill and a ready replay, with the scrub queue and the
atomics' write steps, before new demand requests and prefetches. To keep demand traffic
flowing, a step pass is not taken in a T1 slot that follows a slot that took a step pass
while a new demand request was waiting in the input queue: under load steps and demand
alternate. A step pass needs no replay queue entry: a step that meets a hazard is retried or
waits in the step unit (below), so steps never occupy the replay queue and are never counted
by its admission rule. Step passes follow the tag write bubble rule (``blk``) like any pass
that writes tags.

Each pass carries {kind, op, set, way mask or line, tag} in the pipeline header; kinds:
``MSTEP_LINE`` (a line lookup), ``MSTEP_SET`` (a set with a mask of covered ways),
``MSTEP_INIT`` (power-up initialisation of one way in one set).

Line step (``MSCOPE_LINE``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

One pass looks the line up (T1 read of its set, T2 compare on every powered and on way).
At T3, in this order:

1. An older pass to the same set in T4, D1 or D2 writes tags or data (``sset``), or the
   line or set is locked (an atomic, a refetch): the step is retried from the step unit in
   the next free step slot (no state changes).
2. A pending MSHR holds the line: the step waits in the step unit until that MSHR is
   released (``WAIT_MSHR`` semantics: the fill has been installed with every merged write),
   then is issued again and acts on the installed line. A write that merges into the MSHR
   before its fill therefore completes into the line first, and the step then cleans or
   invalidates it (the race "range clean-invalidate against a write merging into a pending
   MSHR inside the range").
3. The line is in the victim buffer: the step waits until that entry's write response
   (``WAIT_VB`` semantics), ORs a write error of that response into ``error``, then is issued
   again (it normally misses).
4. Hit in way *h*, by ``op`` and the line's state:

   - clean, dirty: needs a free victim buffer entry, else the step waits until one is free
     (``WAIT_VB_ANY`` semantics) and is issued again. T4 allocates the entry (marked *kept*,
     Victim buffer), writes the tag with dirty = 0 (valid, prefetched and latency kept), sets
     the data RAM address to way *h*; D1/D2 read and correct the line and push it with its
     poison bits into the entry, exactly like a dirty victim; ``did_write`` = 1; an
     uncorrectable word sets ``error`` and logs ``ERR_ECC_UNCORR_VICT``. The dirty-line
     count decreases by one.
   - clean, not dirty: nothing.
   - invalidate: T4 writes valid = 0 (a dirty line is discarded without a write; the
     dirty-line count decreases if it was dirty) and disarms every exclusive monitor entry of
     the line (:doc:`atomic`, Exclusive monitor). No data read, PLRU unchanged, no prefetch
     event.
   - clean-invalidate, dirty: as clean, with the entry not kept, and the tag written
     invalid.
   - clean-invalidate, not dirty: as invalidate.

5. Miss: nothing.

The step is "locked" only from its T3 to its D2: the tag write at T4 sets ``sset``, so
younger passes to the set replay (``WAIT_NONE``) while it is in T4 to D2; nothing blocks the
line while the step waits in the step unit for an MSHR or a victim entry. The step does not
join the per-line order of the replay queue: requests waiting there were not answered and are
not covered.

Set step (``MSCOPE_SET_WAY``, ``MSCOPE_BANK_SWEEP``, way shutdown)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A set pass carries a mask of covered ways: one way (set and way), every way (sweep), way
*w* (shutdown). T1 reads every way of the set at once; T2 gives per way valid and dirty. At
T3:

1. ``sset`` or a lock on the set or on a line of the set: retried.
2. Covered ways reserved by a pending fill (an MSHR that installs into that set and way) are
   left out of this pass and recorded for a revisit (Revisits); ways that are off are left
   out.
3. Action on the remaining covered ways, in one pass:

   - invalidate: every valid covered way made invalid in one tag write (dirty lines
     discarded); the exclusive monitor disarms every entry of each line made invalid, the
     line rebuilt from the way's stored tag, the set and the bank.
   - clean: the lowest covered dirty way is written back (victim entry, kept) and its dirty
     bit cleared; if another covered way is dirty, the step unit issues the same set again.
   - clean-invalidate: every covered clean valid way is made invalid and the lowest covered
     dirty way is written back and made invalid, in one tag write; the set is issued again
     while a covered dirty way remains.
   - a pass with nothing to do writes no tag (no bubble, no ``sset``).
   - a pass that must write back but finds no free victim entry writes nothing and is
     issued again when an entry is free.

The tag word holds every way of the set (:doc:`bank`, Tag array), so several ways are
written in one tag write; only the one way whose line is written back is read from the data
array. PLRU state is not changed by maintenance.

**Sweep cursor.** A sweep issues sets 0 to ``sets_per_bank`` - 1, one a cycle when it has
the slot. A set that must be issued again (more dirty ways, no victim entry, a retry) is
pushed at its T4 into a re-issue queue of four entries, which the step unit serves before
the cursor; the cursor issues only while that queue has room for every set pass in T1 to T4,
so it never overflows. The sweep is complete when the cursor has passed the last set, the
re-issue queue is empty, every revisit is done and the last pass has left D2.

Revisits
~~~~~~~~

A covered way skipped because a pending fill reserves it is revisited after that fill: the
step unit records {set, way, MSHR} in a revisit list with one entry per MSHR (an MSHR reserves
one way, so the list never overflows) and clears the MSHR's bit when it is released. Once
the cursor has passed the last set (set and way: after its first pass), the step unit issues
one set pass per released entry (covered mask = that way) and waits for the rest. A revisit
pass that finds the way reserved again skips it without recording: the new reservation is by
a miss younger than the operation. The fill that the revisit waited for installs the line
(with its merged writes), and the revisit then cleans or invalidates it.

Way shutdown (``MSCOPE_WAY_SHUTDOWN``, way *w*)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

1. In the cycle the operation is taken the bank sets ``shut_pend[w]``; from the next cycle
   T4 victim selection excludes *w* (Ways, enables and partitions).
2. One cycle later the step unit snapshots the MSHRs that are valid, install, and reserve
   way *w* (demand and prefetch), and waits until each of them has been released. A fill,
   prefetch fills included, that lands in *w* meanwhile installs normally.
3. It then sweeps way *w* with clean-invalidate (covered mask = *w*): every dirty line of
   the way is written back (victim entries not kept) and every line made invalid. No revisit
   can arise, since nothing can reserve *w* any more. Lookups keep hitting the lines of *w*
   until the sweep passes their set.
4. After the last pass has left D2 it sets ``off[w]``, clears ``shut_pend[w]`` and pulses
   ``done_valid``. From then on the tag entries of *w* are ignored by lookups (``way_live``)
   and *w* is never allocated into. The tag RAM is shared by every way and stays powered;
   only the way's data RAM loses power.

Way power-up (``MSCOPE_WAY_POWERUP``, way *w*)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine presents it only once the way's data RAM is powered. For every set the step unit
issues one ``MSTEP_INIT`` pass: T1 reads the set, T4 writes it with way *w*'s entry all zero
(invalid, good parity) and the other ways as read; it sets ``blk`` and ``sset`` like any tag
write (two slots a set; ``sets_per_bank`` x 2 cycles when no demand competes), and a stale
pass is retried. The way stays off meanwhile (ignored by lookups, not allocated), so the
sweep runs beside traffic and ``pwr.init_busy`` stays low. After the last set the bank clears
``off[w]`` and pulses ``done_valid``; *w* is allocated into again when ``way_enable[w]`` is
set.

Victim buffer
~~~~~~~~~~~~~

An entry allocated by a clean keeps the line valid in the cache (*kept*). While it waits for
its write response, T3 lets read hits (and prefetches, which are dropped on a hit) to the line
go ahead, since the cache and the entry hold the same data; a write, atomic or exclusive
write to the line waits for the write response (``WAIT_VB``), so a newer copy never reaches
memory ahead of the older one, and so does a tracking read of the snoop filter, so that no
L1 holds the line (and no snoop brings dirty data into it) until then. A clean line is never a dirty victim, so eviction does not
meet the entry. Entries not kept behave as for evictions.

Several line steps in flight
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first bank implementation takes one operation at a time (``STEPS`` = 1 at the top).
A later bank may take up to ``STEPS`` line operations before their completions: it then
holds them in a small queue, issues their passes in order, and pulses one ``done_valid`` per
operation (in any order). Set, sweep and way operations stay one at a time (the engine
sends them alone). The interface comment of ``gib_maint_if`` must then be changed to say so.

Dirty count, idle and events
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every clean or invalidation of a dirty line decreases the bank's dirty-line count
(``pwr.clean``). Written-back lines count in the ``writeback`` performance event. An
uncorrectable word in a written-back line is one ``ERR_ECC_UNCORR_VICT`` event with the line
address and way. Invalidations by maintenance send no prefetch event. Only the invalidate
operation disarms the exclusive monitor (it may discard data); a clean-invalidate, that of a
way shutdown and of a fetch and lock included, writes every dirty line back and leaves the
monitor as it is, like an eviction.

Checkers
--------

``dv/assert/maint/`` holds checker modules bound to the engine:

- ``gib_maint_if_chk``, bound to every ``gib_maint_bank_seq`` (so one per ``gib_maint_if``):
  ``req`` stable and ``req_valid`` held while presented and not taken; no X on
  ``req_valid``, ``req_ready``, ``done_valid``; ``done_valid`` only while an operation is
  outstanding; an operation presented only while fewer than ``STEPS`` are outstanding (with
  ``STEPS`` = 1 no step is outstanding twice); ``req.op`` and ``req.scope`` legal; a
  ``MSCOPE_LINE`` line belongs to this bank by ``bank_of``; ``set`` below ``sets_per_bank``
  and ``way`` below ``num_ways``; the lines of one range command strictly increasing (none
  sent twice); when the sequencer finishes, a single-operation command has had exactly one
  completion and a range command as many completions as lines taken.
- ``gib_maint_engine_chk``, bound to ``gib_maint_engine``: ``done`` one cycle, only while
  ``busy`` and never for a quiesce clean; ``done`` only when every sequencer has finished,
  no operation is presented and no start is pending (with the previous checker: only after
  every bank's last step has completed); no ``req_valid`` outside ``busy``; ``cmd_ready``
  low while ``maint_hold``, ``busy`` or ``q_clean_req``; the four-phase
  ``q_clean_req``/``q_clean_done`` rules (the request side as an environment check);
  ``way_off`` bits rise only in a shutdown's ``done`` cycle and fall only in the cycle after
  a power-up's ``DECODE``, one bit at a time.

Verification notes
------------------

Tests (written from this chapter by the verification owner) need, besides the top-level
races of the requirements, a bank stand-in or the real bank with its step unit. Expected
results come from the reference model's memory image: after a clean's ``DONE`` every line
of the covered set holds in memory the value of the last write answered before the command,
write-back batching on or off;
after an invalidate the lines re-read from memory; ``WROTE`` is set exactly when a covered
line was dirty (clean and clean-invalidate); ``ERROR`` when a written-back line had an
uncorrectable word.
