Power and quiesce controller
============================

.. contents::
   :local:
   :depth: 2

This chapter is the specification of the power and quiesce controller ``gib_pwr_ctrl``
(``rtl/pwr/``): the clock gates of the banks and of the prefetcher with their idle
counters and early wake, SRAM retention on long idle and on quiesce, way power, and the
device side of the AMBA Q-channel. Its inputs and outputs toward the other units are the
unit interfaces ``gib_pwr_bank_if`` and ``gib_pwr_port_if`` (:doc:`interfaces`), the
monitor modports of the bank request, maintenance, prefetch request and prefetch event
interfaces, the configuration record (``gib_pkg::cfg_regs_t``: ``cg_enable``,
``cg_idle_cycles``, ``ret_enable``, ``ret_idle_cycles``, ``ret_wake_cycles``,
``q_clean_first``, ``q_deny_pending``, ``way_enable``) and the flat ports listed under
Ports. The Q-channel rules are those of the AMBA Low Power Interface Specification, Arm
Q-Channel and P-Channel Interfaces, chapter "Q-Channel interface" (sections "Interface
states", "Handshake signaling rules", "Device reset" and "QACTIVE"), cited below as "the
LPI specification".

**Decision (controller choices).** This chapter fixes the following, which the other
chapters leave open or state differently:

- The module is named ``gib_pwr_ctrl`` (the proposed boundary of :doc:`interfaces` calls it
  ``gib_pwr``); its port list (Ports) adds to that boundary the port drain and waiting
  inputs, the prefetch request monitor and the maintenance hold and busy signals.
- The early wake from the ports is registered in the controller: it opens the gate from
  the cycle after ``wake``, which is still one edge before the bank needs its first edge
  (Early wake and the latency budget). The gate enable is combinational only in the
  bank's direct inputs (a flit on ``bank_req``, a maintenance request), which come from
  registers.
- Retention on long idle is cache-wide: every bank enters it together, once the whole
  cache has been idle (every bank and the prefetcher gated, no port busy, no maintenance)
  for ``ret_idle_cycles`` cycles. Since every port must be held while any bank is in
  retention (:doc:`architecture`, Power features), retaining one bank while the others
  serve traffic is not possible anyway.
- A ``cg_idle_cycles`` value below 2 acts as 2.
- Quiesce always ends with the RAMs of every bank in retention; ``q_clean_first`` chooses
  whether dirty lines are first written back.
- Quiesce is denied only while the controller has not yet committed to stop (before the
  clean request or the gate closure); after that a request waiting at a port is served
  after the exit.

Structure and files
-------------------

.. code-block:: text

   qreqn --> gib_sync_2ff --> gib_pwr_qch (LPI device states) --> qacceptn, qdeny, q_state
                                   | stop_req, exit_req   ^ stop_done, deny, seq_ready
                                   v                      |
   ports busy, inflight,   --> gib_pwr_seq (hold, drain, clean, retention, wake) --> hold,
   waiting; banks idle,        retain, force_off, q_clean_req, maint_hold
   clean, init_busy;
   gate states                     | force_off
                                   v
   port wake, bank_req,    --> gib_pwr_gate x (num_banks + 1) --> bank_gclk[b], pf_gclk
   maint req, pf events        (idle counter, early wake, gib_clock_gate)

   way_enable, way_off     --> way power register --> way_power_en (every bank)

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - File
     - Content
   * - ``gib_pwr_ctrl.sv``
     - Top of the unit: parameter check, QREQn synchronizer, wake and idle collection,
       port hold, QACTIVE, way power, instances of the gates, the sequencer and the
       Q-channel state machine.
   * - ``gib_pwr_gate.sv``
     - One clock gate: idle counter, early wake register, forced closure, one
       ``gib_clock_gate``.
   * - ``gib_pwr_seq.sv``
     - Sequencer: hold, drain, whole-cache clean, gate closure, retention entry, wake
       time, for both long-idle retention and quiesce.
   * - ``gib_pwr_qch.sv``
     - Q-channel device state machine, QACCEPTn and QDENY registers, Q_STATE.
   * - ``gib_pwr.f``
     - File list, in dependency order.

Clocks
------

``gib_pwr_ctrl`` and everything in it run on the free-running ``clk``. It generates one
gated clock per bank (``bank_gclk[b]``) and one for the prefetcher (``pf_gclk``), each from
one ``gib_clock_gate`` whose scan input is ``test_en``. The gated clocks are the same clock
as ``clk`` (same edges, balanced by the clock tree through the gate cell): the paths
between the gated units and the units on ``clk`` are ordinary synchronous paths and need
no synchronizer. The only asynchronous input is ``qreqn``.

Clock gates
-----------

Idle
~~~~

A bank is idle when its ``gib_pwr_bank_if.idle`` is high. The bank registers it as the AND
of: demand and prefetch input queues empty, no flit on its ``req_i`` (``req_i.valid``
low), tag pipeline T1-T4 empty, post-pipeline data stages empty, replay queue empty, no
MSHR valid, no fill-response buffer entry, victim buffer empty (so every writeback has had
its write response), response buffers empty, no tag initialisation sweep, the event queue
empty and the write data buffer empty. When the maintenance engine exists the bank adds
"no maintenance operation running" (:doc:`interfaces`, Power, bank side). ``idle`` is one
register behind the state it describes. A victim held by write-back batching
(:doc:`wbatch`) is in the victim buffer, so a bank that holds victims is not idle: its gate
stays open, it keeps ``qactive`` high and it delays long-idle retention until the batch
drains (at the latest after ``WB_HOLD.CYCLES``).

The prefetcher is idle when its ``idle`` output is high: no event arriving, event queue
empty, engine, walk, ranking and emission idle (registered in the prefetcher). The
prefetcher's throttle epoch counter advances only on edges of ``pf_gclk``: epochs count
cycles in which the prefetcher runs.

Idle counter and gate enable
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each ``gib_pwr_gate`` has these inputs: ``idle``; ``wake_early`` (registered cause);
``wake_now`` (combinational cause); ``cg_enable``; ``idle_cycles`` (``cg_idle_cycles``);
``force_off`` (from the sequencer). In each cycle:

- ``qualify`` = ``idle`` AND NOT ``wake_early`` AND NOT ``wake_now``.
- The counter ``cnt`` (8 bits, saturating at 255) counts consecutive qualifying cycles:
  ``cnt_next`` = ``qualify`` ? sat(``cnt`` + 1) : 0.
- ``lim`` = max(``cg_idle_cycles``, 2).
- ``close`` = ``qualify`` AND (``force_off`` OR (``cg_enable`` AND ``cnt_next`` >=
  ``lim``)).
- The enable register ``en_q`` takes NOT ``close`` (reset value 1: open).
- The enable of the cell is ``en`` = ``en_q`` OR ``wake_now`` OR NOT ``rst_n``.

So with the default ``cg_idle_cycles`` = 8, if cycle *i* is the first qualifying cycle,
``en_q`` is low from cycle *i* + 8: the last edge of the gated clock is at the end of cycle
*i* + 7 and the gate is closed 8 cycles after the unit first reports idle (requirement:
within 16). Counted from the unit's last activity (``idle`` is one register behind) this
is 9 cycles. The gate is open during reset (``rst_n`` low), so that every synchronous reset
of the gated unit sees clock edges; it is open at all times while ``cg_enable`` is 0,
except under ``force_off``. ``force_off`` closes the gate as soon as the unit is idle with
no wake cause, without counting and whatever ``cg_enable`` says; the sequencer uses it for
retention and quiesce.

**Rule (work starts only with a wake cause).** The gate decides in cycle *k* from ``idle`` of
cycle *k* - 1 (a register) and the wake causes of cycle *k*: an input that the unit takes at
the edge that ends cycle *k* is not yet seen by ``idle``. So everything that can start work
in an idle bank in cycle *k* is a wake cause in cycle *k* (Wake causes, below): a flit, a
maintenance request, and an eager write-back pass that T1 may take (:doc:`wbatch`, Eager
write-back). With a cause in cycle *k* the gate does not close at its end, and the bank is
not idle from cycle *k* + 1 on (the work it took is in T1 to T4 or its step unit), so it never
stops with work in flight. Every other way in is closed by ``idle`` itself: a fill, a write
response, a snoop response or RACK, a batching drain (``wb_hold`` falling), a memory read
withdrawn by the bandwidth regulation and a scrub or refetch reach or start only in a bank
that has an MSHR, a victim entry, a snoop, grant or error read entry or a pipeline pass in use,
and so is not idle; the prefetcher's hint table runs on the ungated clock and starts no bank work.

Wake causes
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 34 14 36

   * - Gate
     - Cause
     - Kind
     - Source
   * - bank *b*
     - Early wake from any port for bank *b*
     - registered
     - OR over ports of ``port_pwr[p].wake[b]``
   * - bank *b*
     - Flit presented to the bank
     - combinational
     - ``bank_req[b].valid`` (crossbar output register)
   * - bank *b*
     - Maintenance request to the bank
     - combinational
     - ``maint[b].req_valid`` (maintenance engine register)
   * - bank *b*
     - Eager write-back pass offerable
     - combinational
     - ``bank_eager_wake[b]`` = the memory interface's ``eager_ok`` AND a pass due in the
       bank (a set listed and the interval counter run out, one register of
       ``gib_bank_eager``)
   * - bank *b*
     - Exclusive monitor arm in another bank (bank *b*'s monitor must clear its entry of the
       pair at the edge that ends this cycle: :doc:`interfaces`, Decision (monitor))
     - combinational
     - OR over banks *a* other than *b* of ``excl_arm[a].valid`` (bank *a*'s monitor
       register)
   * - prefetcher
     - Prefetch event from any bank
     - combinational
     - OR over banks of ``pf_event[b].valid``
   * - prefetcher
     - Prefetch request waiting at the crossbar
     - combinational
     - ``pf_req.valid`` (the prefetcher's own register; it keeps the gate open until the
       crossbar takes the request)

A combinational cause opens the gate in the cycle it is present, so the edge at the end of
that cycle, the edge at which the unit takes the input, is delivered. Every combinational
cause is a register output (the eager cause an AND of two) followed by one OR, so it meets
the setup of the gate's enable latch. The eager cause is high in every cycle in which the
bank may offer a pass, so an offer is never made in a cycle whose edge the gate withholds. In
an idle bank nothing else holds the offer back (no maintenance operation, no demand waiting,
no victim entry in use, no pass in T2 to T4), so the pass is taken in the cycle the cause
rises, and the cause falls with it (the interval counter reloads). The interval counter and
the eager list advance on the bank's clock: a gated bank keeps a pass that is not yet due
until something else wakes it, and a gated bank with a pass due is woken when ``eager_ok``
rises. The eager cause also counts for long-idle retention (``quiet``) and the quiesce drain
(``drained``) like the other bank causes. Fills and write responses need no wake: they reach only a bank with a valid MSHR or
a victim entry in use, which is not idle. The tag sweep after a way power-up is started by
a maintenance request (a wake) and keeps the bank not idle while it runs.

**Decision (quiet outputs of a gated unit).** The controller relies on every valid, credit
and pulse output of a bank and of the prefetcher being low while the unit is idle (the
bank's ``credit``, ``wd_credit``, ``rd_ret`` and ``wr_done`` valid, ``miss`` and ``wb``
valid, ``pf_event`` valid, ``excl_arm_o`` valid (which also holds ``idle`` low), error and
performance pulses, maintenance ``done_valid``; the
prefetcher's ``pf_req`` valid and counter increments). A pulse register set by the unit's
last activity has cleared within one cycle, before the minimum two counted idle cycles
end, so no pulse is frozen high by the gate. The checker ``gib_pwr_ctrl_chk`` asserts it
for the signals the controller can see.

Early wake and the latency budget
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Read hit to a bank whose gate is closed (:doc:`architecture`, latency budget; cycle 0 is
the AR handshake):

.. list-table::
   :header-rows: 1
   :widths: 8 38 54

   * - Cycle
     - Datapath (budget)
     - Gate of the target bank
   * - 0
     - AR handshake at the port
     - closed (``en_q`` low); ``pwr.wake`` not yet raised (it is not combinational
       from the AXI inputs)
   * - 1
     - port: burst split, slot, bank hash; ``pwr.wake[b]`` high (from registers)
     - ``wake_early`` high: ``qualify`` low, ``en_q`` takes 1 at the end of cycle 1
   * - 2
     - crossbar arbitration into its output register (the bank input register)
     - ``en_q`` high: the latch opens in the low phase; the gated clock has an edge at
       the end of cycle 2 (spare: the bank has no input yet and stays idle)
   * - 3
     - T1: tag RAM address; ``bank_req[b].valid`` high
     - ``en_q`` high, and ``wake_now`` high from ``bank_req[b].valid``; the edge at the
       end of cycle 3, the first one the bank needs, is delivered
   * - 4
     - T2
     - the bank's ``idle`` is low from cycle 4; ``en_q`` stays high (cycle 3 had a
       cause, cycle 4 is not idle)
   * - 5-10
     - T3 to first R beat
     - open until ``lim`` qualifying cycles after the bank is idle again

The gate is open one edge before the bank needs it, and it costs no hit cycle. Two
independent mechanisms guarantee the first needed edge: the early wake (one edge of
margin; it would still be in time if the port raised ``wake`` in cycle 2) and the
combinational cause ``bank_req[b].valid``. A prefetch flit or a request from a port whose
wake was missed is therefore never lost. A write's flit follows the same path; its
acceptance into the bank's write data buffer happens at the same first edge.

Retention
---------

The controller drives ``retain`` of every bank from one register ``retain_q`` (the same
value to every bank). The RAM wrappers are in retention from the cycle after ``retain``
rises (contents kept, no access). Rules (:doc:`interfaces`, Power, bank side):

- ``retain`` rises only while every bank's gate is closed and every port is held; the
  gates are kept closed (``force_off``) for as long as ``retain`` is high and during the
  wake time after it falls.
- After ``retain`` falls, no gated clock edge reaches a bank for at least
  ``ret_wake_cycles`` + 1 cycles (the wake time before the first access, Wake below).
- Every port is held (``hold`` high) from before ``retain`` rises until the wake time has
  passed; the maintenance engine is held (``maint_hold``) over the same span, so no flit
  and no maintenance request can reach a bank in retention or waking. No eager pass is
  offerable then either: ``eager_ok`` needs a memory read in flight (:doc:`wbatch`, Eager
  write-back, When), and a read in flight keeps its MSHR, and so its bank, not idle until
  after its last beat, by which time ``eager_ok`` (one register behind the read side) is
  low.

Long idle
~~~~~~~~~

The cache is *idle for retention* in a cycle when: ``ret_enable`` and ``cg_enable`` are
set; every bank's ``en_q`` and the prefetcher's ``en_q`` are low; no port is busy
(``port_pwr[p].busy``); no maintenance command waits or runs (``maint_cmd_valid``,
``maint_busy``); no combinational wake cause is present; no bank sweeps its tags; the
sequencer is in RUN and the Q-channel is in Q_RUN. A 16-bit saturating counter counts the
consecutive cycles the cache is idle for retention (it is cleared in any other cycle) and
is compared with the live ``ret_idle_cycles``, so a new setting applies at once. The count
compared is the counter register, which does not yet include the current cycle: when the
register holds ``ret_idle_cycles`` in an idle cycle (that cycle is the
``ret_idle_cycles`` + 1-th consecutive idle one) the sequencer raises ``hold`` and
``maint_hold`` (state RHOLD) from the next cycle; in the next cycle, with the holds visible to the ports and
the engine, it checks the idle condition again (an AR taken in the cycle before the hold
makes its port busy) and either raises ``retain`` and ``force_off`` (state RET) or drops
the holds (back to RUN).

Exit from long-idle retention starts on any of: a port busy (an AR or AW waiting, held);
a maintenance command waiting or running; ``ret_enable`` or ``cg_enable`` cleared; a
combinational wake cause (an error elsewhere; asserted against by the checker); a
quiescence request that QHOLD must decide: one that needs the clean (``q_clean_first`` set
and some bank not clean) or one that is to be denied (``q_clean_first`` set and some
cache-as-RAM window active).

Wake
~~~~

On exit the sequencer lowers ``retain`` (state WAKE) and loads an 8-bit counter with
``ret_wake_cycles``; ``force_off``, ``hold`` and ``maint_hold`` stay high. The counter
counts down once a cycle; in the cycle it is zero the sequencer returns to RUN, so
``force_off`` and the holds fall together ``ret_wake_cycles`` + 1 cycles after ``retain``
fell. From then on the gates follow their causes: the AR that was waiting is accepted in
the first cycle ``hold`` is low, its port raises ``wake`` in the next cycle, and the hit
follows the budget above. The first access after long-idle retention pays
``ret_wake_cycles`` + 2 cycles (the exit decision and the wake time) on top of the hit
latency; ``ret_enable`` resets to 0, so the hit latency target holds at the default
settings.

Way power
---------

``way_power_en`` is one register per way, the same to every bank:
``way_power_en[w]`` = ``way_enable[w]`` OR NOT ``way_off[w]`` for *w* below
``CFG.num_ways``, 0 above (reset: ones for the configuration's ways). ``way_off`` comes
from the maintenance engine (:doc:`interfaces`, Decision (way power sequence)): bit *w*
set when a way shutdown of way *w* has completed in every bank, cleared when a power-up
command for *w* starts. A way therefore loses power only after its shutdown has completed
(every line clean-invalidated, fills into it finished) and software has cleared its
``way_enable`` bit; it regains power in the cycle after software sets ``way_enable[w]``,
before the power-up command sweeps its tags. ``way_power_en`` is independent of
retention and of the clock gates: a way that is shut down stays unpowered through
quiesce and long-idle retention, and a powered way keeps its contents in retention.

Handshake with the maintenance engine for way power: ``way_off`` (level, engine to
controller) only. The engine must not report ``way_off[w]`` before every bank has
completed the shutdown of way *w*, and must clear it in the cycle its power-up command
for *w* starts, before any bank sweeps the way.

Q-channel
---------

Device states
~~~~~~~~~~~~~

The six device states of the LPI specification (section "Interface states"), with their
``PWR_STATUS.Q_STATE`` encoding (``gib_regs_pkg::q_state_e``):

.. list-table::
   :header-rows: 1
   :widths: 14 8 10 10 10 48

   * - State
     - Code
     - QREQn
     - QACCEPTn
     - QDENY
     - Controller behaviour
   * - Q_RUN
     - 0
     - 1
     - 1
     - 0
     - Operational.
   * - Q_REQUEST
     - 1
     - 0
     - 1
     - 0
     - Ports and maintenance held, drain, policy (clean or not), gates closed,
       retention; or denial.
   * - Q_STOPPED
     - 2
     - 0
     - 0
     - 0
     - Quiescent: every port held, every bank idle, gated, in retention.
   * - Q_EXIT
     - 3
     - 1
     - 0
     - 0
     - Retention exit and wake time, then QACCEPTn rises.
   * - Q_DENIED
     - 4
     - 0
     - 1
     - 1
     - Operational (holds released).
   * - Q_CONTINUE
     - 5
     - 1
     - 1
     - 1
     - QDENY falls in the next edge, back to Q_RUN.

The state register of ``gib_pwr_qch`` is a ``q_state_e`` and is the ``q_state`` output.
QACCEPTn and QDENY are registers of their own (the LPI specification requires them to be
driven from registers), each changed only on the transitions below, so at most one of them
changes at an edge:

.. list-table::
   :header-rows: 1
   :widths: 16 16 44 24

   * - From
     - To
     - Condition (``qreqn_s`` is the synchronised QREQn)
     - Output change
   * - Q_RUN
     - Q_REQUEST
     - ``qreqn_s`` low
     - none
   * - Q_REQUEST
     - Q_STOPPED
     - sequencer reached STOP (``stop_done``)
     - QACCEPTn falls
   * - Q_REQUEST
     - Q_DENIED
     - sequencer denies (``deny``)
     - QDENY rises
   * - Q_STOPPED
     - Q_EXIT
     - ``qreqn_s`` high and the synchronizer settled
     - none
   * - Q_EXIT
     - Q_RUN
     - sequencer in RUN and no bank sweeps its tags (``seq_ready``), ``qreqn_s`` high
     - QACCEPTn rises
   * - Q_EXIT
     - Q_STOPPED
     - ``qreqn_s`` low (possible only right after reset, see Reset)
     - none
   * - Q_DENIED
     - Q_CONTINUE
     - ``qreqn_s`` high
     - none
   * - Q_CONTINUE
     - Q_RUN
     - always (next edge)
     - QDENY falls

These transitions keep the handshake signaling rules of the LPI specification: QACCEPTn
falls only in Q_REQUEST (QREQn low, QDENY low); QACCEPTn rises only in Q_EXIT (QREQn
high, QDENY low); QDENY rises only in Q_REQUEST (QREQn low, QACCEPTn high); QDENY falls
only in Q_CONTINUE (QREQn high, QACCEPTn high); QACCEPTn low with QDENY high never
occurs.

Reset
~~~~~

QACCEPTn and QDENY reset low (LPI specification, section "Device reset"); the state
resets to Q_STOPPED. The QREQn synchronizer (``gib_sync_2ff``, reset value 1) needs three
edges after reset before its output reflects QREQn, so a 2-bit settle counter keeps the
state machine in Q_STOPPED for the first three cycles. Then: QREQn low, the device stays
in Q_STOPPED (the ports held) until QREQn rises; QREQn high, it moves to Q_EXIT and
raises QACCEPTn (Q_RUN) once every bank has finished its reset tag sweep. ``Q_STATE``
therefore reads Q_STOPPED during the first three cycles after reset whatever QREQn is.
Q_STOPPED out of reset is not a quiesce: the RAMs are not in retention and the gates follow
their idle counters (the banks run their tag sweep if ``clk`` runs); only the ports are
held. Its exit therefore needs no wake time: QACCEPTn rises 4 to 5 cycles after QREQn once
the sweep is done.

Quiesce sequence
~~~~~~~~~~~~~~~~

In Q_REQUEST the state machine raises ``stop_req`` to the sequencer, which runs:

1. **QHOLD.** ``hold`` on every port and ``maint_hold`` to the engine (registers, high
   from the cycle after the sequencer sees ``stop_req``). In every QHOLD cycle:

   - *Deny*: if ``q_deny_pending`` is set and a request waits at any port
     (``port_req_waiting``: ``s_arvalid`` or ``s_awvalid`` of the port), or if
     ``q_clean_first`` is set and a cache-as-RAM window is active (:doc:`lockdown`,
     Q-channel and locked dirty lines), or if ``q_clean_first`` is set, the clean of this
     quiesce has completed, the cache is drained and some bank is still not clean (below),
     the sequencer pulses ``deny`` and returns to RUN; the state machine moves to
     Q_DENIED. The holds fall in the next cycle; the cache runs normally in Q_DENIED and
     Q_CONTINUE.
   - *Drained*: otherwise, once every port has nothing in flight (``port_inflight`` low
     for every port), every bank is idle, no flit is on any ``bank_req``, no maintenance
     request is presented and ``maint_busy`` is low, the prefetcher is idle with no
     request presented and no event arriving, and no bank sweeps its tags: if
     ``q_clean_first`` is set and some bank is not clean, go to QCLEAN, else to QGATE.

   A request still waiting at a port when the cache drains (``q_deny_pending`` clear)
   stays waiting, held; QACTIVE is high, and the SoC power controller may raise QREQn
   again after the accept to let it through.
2. **QCLEAN.** ``q_clean_req`` high (four-phase handshake below) until ``q_clean_done``
   is high, then **QCLEND**: ``q_clean_req`` low until ``q_clean_done`` is low, then back
   to QHOLD. QHOLD now also waits until every bank is idle again, which includes the write
   responses of every writeback the clean started (the victim buffer is empty only then),
   and goes on to QGATE: the clean runs at most once a quiesce (the sequencer remembers
   that it has completed until it is back in RUN). With the ports and the maintenance
   engine held, a line can become dirty during the clean only by the update pass of a
   back-invalidation that the clean's own pass issued (an L1's dirty data written into the
   line, :doc:`snoop`, Back-invalidation); the clean's pass is retried after the update
   pass and cleans the line, and no line can become dirty after the clean, so the cache is
   clean then. A bank whose dirty count was suspect after a tag parity error recounts during that
   sweep, since such a line is made dirty in a set the sweep has not finished
   (:doc:`errors`, note 2; :doc:`bank`, Events, status and power), and shows ``clean`` again.
   The register port is not held: a window enabled during the clean makes its passes skip
   the window's lines, dirty ones included, and keeps the banks from recounting; if the
   window is released again before QHOLD, a bank that holds such a line is still not
   clean when the cache has drained, and the sequencer denies the request rather than
   accept it with that line not in memory. ``deny`` is possible again in QHOLD.
3. **QGATE.** ``force_off`` high: every gate closes at the end of this cycle (every unit
   is idle and no cause is present).
4. **QRET.** Once every gate's ``en_q`` is low, ``retain`` rises (registered).
5. **STOP.** ``stop_done``: the state machine lowers QACCEPTn (Q_STOPPED).

If the sequencer is in long-idle retention (RET) when ``stop_req`` rises, the cache is
already drained, gated and retained: it goes straight to STOP, unless ``q_clean_first`` is
set and some bank is not clean or some cache-as-RAM window is active, in which case it
wakes first (WAKE, RUN, then QHOLD), and QHOLD cleans or denies as above. The other deny
cause, a waiting AR or AW under ``q_deny_pending``, already makes the cache leave
retention (a port busy). In RHOLD it goes to QHOLD; in WAKE it finishes the wake time
first.

**No dirty line is lost.** Across Q_STOPPED every bank's RAMs are powered and in
retention, whatever the policy: with ``q_clean_first`` clear the dirty lines stay in the
data arrays, with it set they have also been written to memory (their write responses
received) before QACCEPTn falls. The SoC may stop ``clk`` in Q_STOPPED; it must keep the
cache's RAM supply (retention) unless ``q_clean_first`` was set, in which case only
clean lines, whose data is in memory, are lost with it. The tag arrays and dirty bits are
in the same retained RAMs.

**Exit.** In Q_STOPPED, ``qreqn_s`` high moves to Q_EXIT, which raises ``exit_req``: the
sequencer lowers ``retain`` (WAKE), waits ``ret_wake_cycles`` + 1 cycles, returns to RUN
(holds released, gates free), and the state machine raises QACCEPTn in the next cycle
(Q_RUN). QREQn high to QACCEPTn high takes the synchronizer (2-3 cycles), one cycle to
Q_EXIT, one to WAKE, ``ret_wake_cycles`` + 1, and one to raise QACCEPTn.

Timing of QACCEPTn on a clean idle cache
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

QREQn falls in cycle *q* (sampled at the end of *q*):

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Event
   * - *q* + 2
     - ``qreqn_s`` low (two synchronizer flops; *q* + 3 if QREQn fell just after the
       edge)
   * - *q* + 3
     - Q_REQUEST (``stop_req`` high)
   * - *q* + 4
     - QHOLD: holds high; drained and clean seen (combinational checks)
   * - *q* + 5
     - QGATE: ``force_off`` high
   * - *q* + 6
     - QRET: every ``en_q`` low, ``retain`` taken
   * - *q* + 7
     - STOP: ``retain`` high
   * - *q* + 8
     - QACCEPTn low (Q_STOPPED)

QACCEPTn falls 8 to 9 cycles after QREQn on a clean idle cache, with either
``q_clean_first`` value (a clean cache skips the clean); the requirement is 64. A gate
still counting (the cache went idle only just before QREQn) closes at QGATE through
``force_off``; it does not add its count.

QACTIVE
~~~~~~~

``qactive`` = ``qactive_q`` OR (OR over ports of ``port_req_waiting``). ``qactive_q`` is a
register (reset 1: the reset tag sweep is start-up work, LPI specification, section
"QACTIVE") of: any port busy, any bank not idle, any bank sweeping its tags, the
prefetcher not idle, a maintenance command waiting or running. The unregistered OR of
every port's ``s_arvalid`` and ``s_awvalid`` (the top wires it as ``port_req_waiting``)
lets QACTIVE rise while ``clk`` is stopped in Q_STOPPED; it is an input-to-output path of
the top to be constrained at integration (:doc:`architecture`, Decision (Q-channel reset
and QACTIVE)). QACTIVE has no effect on the state machine.

Handshakes with the maintenance engine
---------------------------------------

These are the ports that ``gib_maint`` must provide (:doc:`interfaces`, proposed boundary,
refined here):

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Signal
     - Direction
     - Rule
   * - ``q_clean_req``
     - pwr to maint
     - Four-phase level. Raised by the controller (QCLEAN) only while ``q_clean_done`` is
       low; held high until ``q_clean_done`` is high; then lowered. While it is high the
       engine cleans the whole cache (one ``MSCOPE_BANK_SWEEP`` with ``MOP_CLEAN`` per
       bank, every line written back and kept valid and clean), after any command it has
       already taken. It needs no ``cmd_ready``: ``maint_hold`` does not apply to it.
   * - ``q_clean_done``
     - maint to pwr
     - Raised once every bank has reported ``done_valid`` for its sweep; held high until
       ``q_clean_req`` is low; then lowered. Rises only while ``q_clean_req`` is high.
   * - ``maint_hold``
     - pwr to maint
     - Level. While high the engine takes no new software command (``cmd_ready`` low). A
       command taken before ``maint_hold`` rose runs to its end. High in long-idle
       retention, during the wake time and through quiesce.
   * - ``maint_busy``
     - maint to pwr
     - Level. High from the cycle after the engine takes a software command until its
       completion, and while it runs the quiesce clean. Every bank operation the engine
       presents (``req_valid``) lies inside a busy span.
   * - ``maint_cmd_valid``
     - regs to pwr
     - The register block's command valid (monitored): a command waiting for the engine
       wakes the cache from long-idle retention and makes QACTIVE high.
   * - ``way_off``
     - maint to pwr
     - See Way power.

The engine must never present ``maint[b].req_valid`` while ``retain`` is high or during
the wake time; the holds above guarantee it for a correct engine, and the checker asserts
it.

Ports
-----

``gib_pwr_ctrl #(parameter string CONFIG = "datacenter_nvme", parameter gib_pkg::cfg_t CFG =
gib_pkg::cfg_by_name(CONFIG))``:

.. code-block:: text

   clk, rst_n, test_en                          // clk: free-running; test_en: scan, gates open
   gib_pwr_bank_if.ctrl bank_pwr [NB]           // idle, clean, init_busy in; retain, way power
   gib_pwr_port_if.ctrl port_pwr [NP]           // hold out; busy, wake in
   input  logic [NP-1:0] port_inflight          // port: accepted transaction not finished
   input  logic [NP-1:0] port_req_waiting       // top: s_arvalid[p] | s_awvalid[p]
   gib_bank_req_if.mon  bank_req [NB]           // valid: direct wake
   gib_maint_if.mon     maint    [NB]           // req_valid: direct wake
   input  logic [NB-1:0] bank_eager_wake        // bank: eager pass offerable, direct wake
   gib_pf_req_if.mon    pf_req                  // valid: prefetcher wake, drain
   gib_pf_event_if.mon  pf_event [NB]           // valid: prefetcher wake
   gib_excl_arm_if.mon  excl_arm [NB]           // valid: wake of every other bank
   input  logic         pf_idle                 // prefetcher idle (registered)
   output logic [NB-1:0] bank_gclk               // gated clock of bank b
   output logic         pf_gclk                 // gated clock of the prefetcher
   gib_cfg_if.unit      cfg                     // cg_, ret_, q_ fields, way_enable
   input  logic [MAX_WAYS-1:0] way_off          // maint: way shut down in every bank
   input  logic         maint_cmd_valid         // regs: command waiting
   input  logic         maint_busy              // maint: command or quiesce clean running
   output logic         maint_hold              // maint: take no new command
   output logic         q_clean_req             // maint: clean the whole cache (4-phase)
   input  logic         q_clean_done
   input  logic         qreqn                   // asynchronous
   output logic         qacceptn, qdeny         // registers
   output logic         qactive                 // register OR port_req_waiting
   output gib_regs_pkg::q_state_e q_state       // PWR_STATUS.Q_STATE

``NB`` = ``CFG.num_banks``, ``NP`` = ``CFG.num_ports``. ``port_pwr[p].hold`` =
``hold_q`` OR NOT ``qacceptn_q`` OR (OR of every bank's ``init_busy``): the ports are held
by the sequencer, whenever QACCEPTn is low (reset, Q_STOPPED, Q_EXIT), and while any bank
sweeps its tags. The elaboration check refuses a
configuration that ``gib_pkg::cfg_check`` refuses.

Integration in the top
----------------------

``gib_l2c_top`` instantiates one ``gib_pwr_ctrl #(.CFG(CFG))`` as ``u_pwr`` and runs the
units on these clocks:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Unit
     - Clock
   * - ``gib_bank`` *b*
     - ``clk`` = ``u_pwr.bank_gclk[b]``; ``rst_n`` = the synchronised core reset (the
       gate is open while it is low)
   * - ``gib_prefetch``
     - ``clk`` = ``u_pwr.pf_gclk``
   * - ports, crossbars, memory interface, register file, maintenance engine, power
       controller, the ``now`` counter
     - ``clk`` (free-running)

Connections:

- ``bank_pwr`` = the ``pwr_bank[NB]`` array (the banks' ``pwr`` and the register block's
  ``pwr_mon``); ``port_pwr`` = ``pwr_port[NP]``; ``bank_req`` = ``bank_req[NB]``;
  ``maint`` = ``maint[NB]``; ``bank_eager_wake[b]`` = bank *b*'s ``eager_wake`` (an input
  left unconnected, as in a unit testbench without banks, is 0); ``pf_req`` = ``pf_req``; ``pf_event`` = ``pf_event[NB]``;
  ``pf_idle`` = the prefetcher's ``idle``; ``cfg`` = ``cfg``; ``test_en`` = the top input
  (every gate open for scan).
- ``port_req_waiting[p]`` = ``s_arvalid[p] | s_awvalid[p]`` (top inputs).
- ``port_inflight[p]`` = ``pwr_port[p].inflight``, the port's accepted transactions
  (:doc:`interfaces`, Power, port side): a master that keeps an AR or AW waiting during a
  quiescence request with ``q_deny_pending`` clear does not prevent the accept; the
  request stays waiting, held, until the exit.
- ``maint_cmd_valid`` = the register block's ``maint_cmd_valid``; ``maint_busy``,
  ``way_off`` and ``q_clean_done`` from ``gib_maint_engine``, ``maint_hold`` and
  ``q_clean_req`` to it; the engine's ``way_pwr_on`` = ``pwr_bank[0].way_power_en`` (the
  same value reaches every bank); the register block's ``maint_way_off`` = ``way_off``.
- ``qreqn``, ``qacceptn``, ``qdeny``, ``qactive`` = the top's Q-channel pins; ``q_state``
  to the register block's ``q_state`` (``PWR_STATUS.Q_STATE``).
- File lists: ``rtl/pwr/gib_pwr.f`` after ``rtl/regs/gib_regs.f`` (the controller uses
  ``gib_regs_pkg::q_state_e``) in every list that builds the top (lint, elaboration, the
  top-level tests, synthesis and the gate-level test); the checkers of ``dv/assert/pwr/``
  are bound by module name and run in every top-level test.

Reset values of the configuration (:doc:`registers`): ``cg_enable`` = 1 with
``cg_idle_cycles`` = 8, so the banks and the prefetcher are clock-gated from reset;
``ret_enable`` = 0 (no long-idle retention), ``ret_wake_cycles`` = 16, ``ret_idle_cycles``
= 4096; ``q_clean_first`` = 0 and ``q_deny_pending`` = 0 (a quiescence request keeps the
dirty lines in retention and is never denied).

What the other units provide:

- **Port.** ``inflight`` (``gib_pwr_port_if``): ``busy`` without its ``s_arvalid`` and
  ``s_awvalid`` terms (AR or AW FIFO entry, burst being split or collected, candidate,
  request register, read ordering table entry until RLAST, busy slot, write transaction,
  B waiting), an OR of register outputs, high from the cycle after an AR or AW handshake
  to the cycle of the last R beat or the B handshake (checker ``gib_port_pwr_chk``).
  ``wake`` from registers, from cycle 1. ``hold`` obeyed in the cycle it is high
  (``s_arready`` and ``s_awready`` are ANDed with NOT ``hold``).
- **Bank.** ``idle`` and ``clean`` registered; ``idle`` is also low while a maintenance
  operation runs (one of its terms is the step unit's busy, high from the cycle after the
  bank takes the operation to its ``done_valid``; the request itself is a direct wake);
  every valid, credit and pulse output is low while idle (Decision (quiet outputs of a
  gated unit)): each is either counted in ``idle`` (queues, MSHRs, victim buffer, response
  buffers, event queues, the performance pulse stages) or a one-cycle pulse of the cycle
  before. The bank keeps no free-running state: its timestamps (MSHR issue time, T4 access
  time) come from the top's ``now`` counter, and no scrub or refresh runs while idle.
  ``eager_wake`` (``gib_bank_eager``'s ``wake``): ``eager_ok`` AND a pass due, high
  whenever an eager pass may be offered, so an idle bank starts no pass without it.
  ``retain`` reaches every RAM wrapper of the bank (tag, data, MSHR data, write data and
  response buffers) and ``way_power_en`` the power control of the data RAMs of each way
  (the tag RAM, shared by every way, is powered while any way is).
- **Prefetcher.** ``idle`` registered and low while a request is presented, an event is
  arriving or any work is queued; counter pulses low while idle; its throttle epoch
  counter advances on ``pf_gclk`` edges only.
- **Register block.** ``q_state`` input, ``pwr_mon`` (``init_busy`` of every bank).

Timing
------

Every output of ``gib_pwr_ctrl`` to another unit is a register or an OR of a few
registers (``hold``), except ``qactive`` (register OR the AXI valid inputs) and the gated
clocks. Every input goes to a register through at most: the OR of ``NP`` wakes per bank
and the idle counter's 8-bit increment and compare (gates); the AND of the drain terms
(``NP`` + ``NB`` + a few) and the policy (sequencer); the 8-bit down-counter with a zero
test (wake time); the 16-bit counter and its compare (long idle). The gate enable of a bank
is ``en_q`` OR its three combinational causes (two register outputs and the AND of two) OR
``rst_n``, ahead of the gate latch. No path needs two
stages at 500 MHz.

Checkers
--------

Bound checkers in ``dv/assert/pwr/``:

- ``gib_pwr_qch_chk`` (bound to ``gib_pwr_ctrl``): the LPI handshake signaling rules on
  the pins (QACCEPTn falls only with QREQn low and QDENY low; rises only with QREQn high
  and QDENY low; QDENY rises only with QREQn low and QACCEPTn high; falls only with QREQn
  high and QACCEPTn high; never QACCEPTn low with QDENY high; QACCEPTn and QDENY never
  change at the same edge; after reset both low until QREQn has been high); the
  controller-side rules on QREQn (falls only in Q_RUN, rises only in Q_STOPPED or
  Q_DENIED) as environment checks; ``q_state`` consistent with QACCEPTn and QDENY.
- ``gib_pwr_gate_chk`` (bound to ``gib_pwr_gate``): the gate is closed only while the unit
  is idle; a combinational cause always opens it; an early wake opens it in the next
  cycle; an independent count model says when ``en_q`` must be low (``lim`` qualifying
  cycles) and when it must be high; open in reset and with gating off.
- ``gib_pwr_ctrl_chk`` (bound to ``gib_pwr_ctrl``): ``retain`` high only with every gate
  closed and every port held; after ``retain`` falls no gate opens for ``ret_wake_cycles``
  + 1 cycles; no ``bank_req`` flit or maintenance request while retained or waking; a
  gated bank's monitored outputs (``credit``, ``wd_credit``, ``pf_event`` valid,
  maintenance ``done_valid``) are low; in Q_STOPPED every port is held, every bank idle
  and in retention and, if ``q_clean_first``, clean; ``way_power_en[w]`` falls only with
  ``way_off[w]`` set and ``way_enable[w]`` clear; the four-phase clean handshake; QACTIVE
  high while a request waits at a port.

Limitations
-----------

- Write-back batching: a quiesce drains every held victim first. The sequencer's
  ``wb_flush`` register is high in ``QHOLD``, ``QCLEAN``, ``QCLEND``, ``QGATE``, ``QRET``
  and ``STOP``; while it is high the memory interface's batch state stays ``PASS`` (held
  victims are written, waking the DRAM if it sleeps) and no eager write-back pass is made,
  and the drained condition (every bank idle) waits for their write responses. On a cache
  with held victims QACCEPTn therefore follows the DRAM exit latency and the writebacks;
  the 64-cycle figure is for a clean idle cache, whose victim buffers are empty.

- A quiescence request during a long stream of prefetches waits for the prefetch queue to
  drain into the banks: the controller has no way to cancel queued prefetches.
- ``qactive`` has a combinational path from the top's ``s_arvalid`` and ``s_awvalid``
  inputs (so that it rises while ``clk`` is stopped); the integrator constrains it as an
  input-to-output path.
- While a bank's gate is closed its configuration inputs are not sampled: the bank reads
  ``way_enable`` and ``part_way_mask`` combinationally at T4, so a change takes effect with
  the first flit after the wake, as it does on an ungated clock.
