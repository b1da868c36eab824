Slave port microarchitecture
============================

.. contents::
   :local:
   :depth: 2

This chapter describes ``gib_port``, the AXI4 slave port with AXI5 atomics, one instance
per requester. It turns AXI bursts into line requests (``gib_line_req_if``), keeps AXI order
per ID, merges the returns of a burst that spans banks back into burst order, and answers
unsupported requests itself. The rules it implements are those of :doc:`interfaces`
(``gib_port`` port list, line request, read return, write done, power port side),
:doc:`ordering` (per-ID order, atomics' IDs, non-interleaved R, slot allocation, burst
merge, W order) and :doc:`errors` (requests the IP does not support).

Structure
---------

.. code-block:: text

            AR ----> gib_port_ar ----------------------+ read line candidate
                     decode, AR FIFO (2),              |
                     read splitter                     v
                          | claim                  +---------+     +-------------+
                          v                        | request |---->| request     |--> req_o
                     gib_port_rob  <---- alloc ----| arbiter |     | register    |  (flit,
   R <-- beat register, <- read ordering table,    | (RR, 2) |     +-------------+   wdata)
         R FIFO (2)       read slots, slot RAM,    +---------+
                          R scheduler                  ^
                          ^   ^ rd_ret_i               |
                          |   | (ready high)           | write line candidate
                          |   |                        |
            AW ----> gib_port_aw ----> gib_port_wcol --+
                     decode, atomics,  W collector,
                     AW FIFO (2)       line buffer, candidate register
                          | claim           | lines formed, last W
                          v                 v
   B <-- B register <- gib_port_btrk: write ordering table, write transactions,
                       write slots, B scheduler  <--- wr_done_i (ready high)

.. list-table:: Submodules (``rtl/port/``)
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Function
   * - ``gib_port``
     - Instantiates the submodules; request arbiter and request register; ``busy``,
       ``inflight`` and ``wake``.
   * - ``gib_port_ar``
     - AR decode, read ordering table claim, AR FIFO, read splitter.
   * - ``gib_port_aw``
     - AW decode (bursts, exclusives, atomic legality), claims in both ordering tables,
       AW FIFO.
   * - ``gib_port_wcol``
     - W collector: walks the head AW line by line, masks and merges W beats into the line
       buffer, forms the write line request in its candidate register.
   * - ``gib_port_rob``
     - Read ordering table, read slots (the reorder buffer) with their data in the slot
       RAM, R scheduler, beat register and R FIFO.
   * - ``gib_port_btrk``
     - Write ordering table, write transactions, write slots, B scheduler and B register.
   * - ``gib_port_trk``
     - Coherent ports: tracking table, read completion queue and RACK flits, count of the
       outstanding reads of more than one line request.
   * - ``gib_port_snp``
     - Coherent ports: snoop queue, AC, CR and CD, the snoop response line register and the
       arbiter of ``snp_rsp_o`` (snoop responses and RACK flits).
   * - ``gib_port_burst_dec``
     - Decode of one burst's address fields: total bytes, lines touched, WRAP container,
       unsupported cases, exclusive rules. Combinational; used by the AR and AW stages.
   * - ``gib_port_line_calc``
     - Geometry of the current line of a burst: beats in the line, byte range, beat
       stepping and the next line. Combinational; used by the read splitter and the W
       collector.
   * - ``gib_port_pkg``
     - Burst geometry, slot metadata and the AR and AW descriptors; the ACE decode functions
       (``ar_coh_dec``, ``aw_coh_dec``).

Sizes
-----

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Structure
     - main
     - smallest
     - Set by
   * - Read slots (lines of reorder buffer)
     - 32
     - 8
     - ``CFG.rslots_per_port``
   * - Write slots; write transactions
     - 16; 16
     - 4; 4
     - ``CFG.wslots_per_port``
   * - Ordering table entries, read and write
     - 16 each
     - 4 each
     - ``CFG.ids_tracked``
   * - AR FIFO, AW FIFO, R FIFO (behind the beat register)
     - 2 each
     - 2 each
     - fixed
   * - Reorder buffer data: slot RAM (``gib_ram_1r1w``), 2 x slots words of 256 bits
     - 64 x 256 = 16,384 bits (1R1W macros)
     - 16 x 256 = 4,096 bits (1R1W macros)
     - slots x 512
   * - Write line data in flops: line buffer, candidate register, request register
     - 3 x 576 = 1,728 bits
     - 3 x 576 = 1,728 bits
     - fixed

**Decision (slot RAM).** The reorder buffer's data is one ``gib_ram_1r1w`` of
``2 x CFG.rslots_per_port`` words of 256 bits, a half line a word, at address
``{slot, half}``. A read return carries one half (256 bits) a cycle and is written in its
own cycle through the one write port; the R scheduler reads one half a cycle through the read
port. One RAM of half-line words rather than two RAMs (one per half) keeps a single write
port busy at most once a cycle, which is what the returns need, and a single read port whose
word holds every beat of the half it addresses (two beats of 128 bits, four of 64). In the
main configuration the wrapper tiles the 64 x 256 array onto four ``fakeregfile_64x64``
macros (one depth tile, four column tiles); in the smallest configuration the 16 x 256 array
(4,096 bits) goes onto register-file tiles as well (the wrapper keeps only arrays of at most
511 bits in flops). The slot metadata, responses (two bits per 128-bit granule),
chain links and fill bits stay in flops: they are read by the scheduler's choice in the same
cycle.

A write slot holds no data: the line's data and strobes travel beside the header in the line
request (``gib_line_req_if.wdata``), so a write slot holds only the index of its write
transaction until the line's write done returns.

**Decision (write line data).** Write data is collected in the W collector's line buffer,
moved with the formed line into the candidate register and with the grant into the request
register, which drives ``req_o.wdata`` beside ``req_o.flit``. These are one line each
(576 bits of data and strobes), 1,728 bits in all; each is one line, not an array of
lines, and they are the collector's merge stage and the port's output stage, and a RAM
there would need the same registers around it (the merge
reads and writes the collecting line every beat; the output must hold its data stable until
taken). The headers in the candidate and request registers carry no data.

Read path
---------

AR stage
~~~~~~~~

The AR is decoded combinationally from the AR inputs (``gib_port_burst_dec``):

- unsupported bursts (reserved ``ARBURST``, ``ARSIZE`` wider than the bus, WRAP with a
  length other than 2, 4, 8 or 16 beats or a start unaligned to ``ARSIZE``) are marked
  as errors: they send no line request and are answered from one read slot with
  ``ARLEN + 1`` beats of zero data and SLVERR (:doc:`errors`);
- an exclusive read (``ARLOCK`` 1) becomes ``OP_EXCL_READ`` only if it meets the AXI
  exclusive rules and its monitored bytes lie in one line (see exclusives below); otherwise
  it is a plain ``OP_READ``;
- ``pc`` is ``ARUSER[11:0]`` on a port with a PC (``CFG.pc_port_mask``), else
  ``gib_pkg::pc_context``; ``partition`` is folded into range; ``read_alloc`` is
  ``ARCACHE[2]``.

``s_arready`` is high when ``pwr.hold`` is low, the AR FIFO has room and the read ordering
table accepts the ID (see below). The handshake writes the decoded descriptor, with its
ordering table entry, into the two-entry AR FIFO.

Read splitter
~~~~~~~~~~~~~

The splitter walks the burst at the AR FIFO head one line a cycle and offers each line as a
read line candidate: the flit and the metadata of its read slot (first beat's offset, beat
step, offset bits that advance, beats in the slot, whether the slot ends the burst). The
line geometry (``gib_port_line_calc``) is:

- INCR: the beats up to the end of the line; the first beat of an unaligned burst starts
  at its address, later beats are aligned to ``ARSIZE``. A burst continues into the next
  4 KiB page after a page's last line (modulo 2^40).
- WRAP with a container of at most one line (at most 64 bytes): the whole burst is one line
  request covering the container.
- WRAP with a container of more than a line (up to 16 beats of 16 bytes, 256 bytes): line
  by line, the container's first line following its last; a start inside a line visits that
  line twice (first and last line request).
- FIXED: one line request per beat, each for the same bytes, so each beat's read is
  performed after the earlier beats. A FIXED exclusive read is the exception: it is one
  ``OP_EXCL_READ`` line request whose read slot gives every beat (see exclusives below).

``byte_first`` and ``byte_last`` cover the beats in the line. A candidate is taken only when
the request arbiter grants it, which allocates its read slot in the same cycle; the splitter
then steps to the next line, and the head leaves the FIFO with its last line. The splitter
therefore allocates read slots in AR order, one per line, before each line request leaves;
a burst longer than the free slots sends its first lines and the rest as slots free.

Read ordering table
~~~~~~~~~~~~~~~~~~~

``CFG.ids_tracked`` entries, each with an ID, a count of outstanding bursts, an atomic flag
and the head and tail of the ID's chain of read slots. The lookup is a parallel compare of
the ID against every valid entry.

- An AR joins the valid entry of its ID, or takes a free one; it waits
  (``s_arready`` low) when no entry is free, when its ID's entry is held by an atomic, when
  the write ordering table holds an atomic of that ID (or the B register holds such an
  atomic's B), while an atomic of the same ID is offered on AW, and, if it needs a free
  entry, while an atomic with read data is offered on AW (see AW acceptance).
- An atomic with read data takes a fresh entry (flag set); an atomic of any kind is
  accepted only while the table has no entry for its ID.
- A burst leaves its entry's count when its RLAST beat is taken on R (a two-entry release
  FIFO follows the RLAST beats through the R FIFO), so an ID stays in use until its last
  beat has actually been sent. An entry is free when its count is zero.

Read slots and reorder buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A granted read line candidate takes the lowest free slot: the slot is marked busy, its
metadata is written and the slot is appended to its ID's chain (the chain of one ID is
therefore in AR order). The slot number goes into the flit's ``rslot``. Each read return
writes its half (256 bits) into the slot RAM at ``{slot, half}``, one cycle after it arrives,
from a write register (so no path runs from a bank's output queue through the response
crossbar's arbitration into the RAM's pins), and its two responses into the slot's flops,
and sets the half's arrival bit;
``rd_ret_i.ready`` is high at all times. A line request's return carries only the halves
its byte range touches (:doc:`interfaces`, Read return, Decision (halves returned)); at
allocation the slot marks the other half arrived (``gib_pkg::rd_ret_halves`` of the granted
flit's ``byte_first`` and ``byte_last``), so a single-beat read waits for one transfer. A
slot is freed when it has been drained and both halves have arrived, so a late half never
lands in a reused slot. An error answer's slot is
allocated with both halves marked arrived and SLVERR responses, and its beats carry zero
data.

R scheduler
~~~~~~~~~~~

An ID is ready to start a burst when its head slot holds the half of its first beat, or
that half arrives in this cycle. Between bursts a round-robin arbiter picks one of the IDs
whose first half is already held (a choice from registers only, so it does not wait for the
return); when there is none, an ID whose first half arrives in this cycle starts at once, its
head slot being the return's slot (bypass). An ID passed over for one already ready is ready
itself in the next cycle. The scheduler then stays on the chosen ID until the burst's RLAST
(R beats of one burst are never interleaved). Inside a burst it sends one beat a cycle from
the ID's head slot, stepping the beat offset by the slot metadata (INCR, WRAP inside the
container, FIXED); when the slot's last beat leaves, the next slot of the chain becomes the
head. If a later line of the burst has not returned, R has a gap; no other burst fills it.

The head pointers of the ordering table and the slot metadata have no reset: a head pointer
holds a value only while its ID's chain is not empty (``ent_ne_q``), a slot's metadata only
while the slot is allocated (``slot_busy_q``). The scheduler reads both through a mask by
that state (slot 0 for an empty chain, zero metadata for a free slot), so every index and
select of the scheduler is defined from reset on. The RTL acts on no masked value; the mask
is there for the synthesized netlist started from unknown values, whose gates would
otherwise carry an unknown head pointer past the gating by ``ent_ne_q`` into ``s_rvalid``
(after reset, and again whenever a chain empties and its head takes the link of a slot that
has none).

Each emitted beat is loaded into the beat register with its ID, response and RLAST, and
takes its data from one of two sources:

- the slot RAM: the scheduler reads the beat's half (``{slot, half}``) in the cycle it emits
  the beat, and the beat register selects the beat's lanes from the RAM output in the next
  cycle (read-ahead by one cycle). The RAM address comes from registers only (the locked ID's
  head slot, or the round-robin choice among the ready IDs), so it has no path from
  ``rd_ret_i``;
- the return (bypass): when the half the beat needs arrives in this cycle, its lanes are
  taken from ``rd_ret_i`` into the beat register. A read of that half from the RAM in the
  same cycle would return the old word (the RAM returns old data on a read of the address
  being written), so the bypass is also what makes the same-cycle case correct. In the
  next cycle the half is readable (arrival bit set) while its RAM write is under way: a read
  of that word takes it from the write register instead of the RAM output. A beat of an
  error answer takes zero data and SLVERR.

The beat register drives R while the two-entry R FIFO behind it is empty; otherwise, or when
``s_rready`` is low, its beat moves into the FIFO in the next cycle, so RAM data is always
used in the cycle after its read and ``s_rvalid`` with its payload is held until taken.
``s_rvalid`` is the OR of the beat register's and the FIFO's valid, both registers; the R
payload is a two-way choice between the beat register (RAM output lanes or bypass data) and
the FIFO head. A beat is emitted only while the FIFO entries plus the beat register leave
room for one more (a condition on registers only, with no path from ``s_rready``), so the
beat register always finds room and every source has the same one-cycle latency into R: a
return in cycle *k* that holds the next beat gives ``s_rvalid`` in cycle *k* + 1, and the
following beats, from the RAM, follow in *k* + 2, *k* + 3 and so on without a gap. Since a
burst whose first half is present is ready while the previous burst's last beat is emitted,
bursts follow each other on R without an idle cycle.

A slot frees in the cycle its last beat is emitted (with both halves in): its RAM word was
read in that cycle, before any return of the slot's next allocation can be written.

Deadlock hazard. While R is inside a burst whose next line has no slot yet, only that
burst's own drained slots can free, and the splitter is working on that very burst (slots
are allocated in AR order). A write-side candidate that takes a read slot (an atomic with
read data, or an illegal atomic answered SLVERR on R) is therefore eligible only while at
least two slots are free, so it never takes the last one.

Write path
----------

AW stage
~~~~~~~~

The AW is decoded like an AR (unsupported bursts: SLVERR on B, W beats consumed, no line
request), plus:

- an exclusive write (``AWLOCK`` 1, ``AWATOP`` 0) becomes ``OP_EXCL_WRITE`` if it meets the
  AXI exclusive rules and its monitored bytes lie in one line (see exclusives below);
  otherwise it is completed by the port with OKAY, writing nothing;
- an atomic (``AWATOP`` not 0) is checked against the legal atomics of :doc:`interfaces`
  (decision: legal atomics): AtomicStore, AtomicLoad and AtomicSwap of 1, 2, 4 or 8 bytes in
  one INCR beat aligned to the size; AtomicCompare of 2 to 32 bytes aligned to half the
  size, in one INCR beat when it fits the bus, else in full-width beats, INCR from the
  container start and WRAP from its upper half; ``AWLOCK`` 0; no reserved ``AWATOP``. An
  illegal atomic sends no flit and is answered SLVERR on B and, if it returns data
  (``AWATOP[5]`` = 1, see the decision below), on its R beats, data zero: ``AWLEN`` + 1
  beats, or (``AWLEN`` + 1) / 2 for an AtomicCompare of more than one beat, from one read
  slot.

**Decision (atomics that return data).** The port sends R beats for an atomic exactly when
``AWATOP[5]`` is 1: AtomicLoad, AtomicSwap, AtomicCompare and every reserved encoding of
type ``11`` (``AWATOP[5:4]`` = ``11`` with ``AWATOP[3:0]`` other than ``0000`` swap and
``0001`` compare). A manager that issues type ``11`` expects read data, as for AtomicSwap and
AtomicCompare (AMBA AXI Protocol Specification, section A7.4, Atomic transactions); a B
alone would leave it waiting for R with its ID in use. The reserved encoding is illegal: it
gets SLVERR on both R and B, performs no write, and gets ``AWLEN`` + 1 R beats as an
AtomicSwap would (:doc:`atomic`, Decision (reserved AWATOP of type 11)). It therefore also
takes a read ordering table entry and a read slot like any atomic with read data, and its
ID stays in use until its RLAST and its B have been taken. For every legal atomic the beat
count above equals ``max(1, inbound size / bus bytes)`` (atomic and exclusive flits,
below).

``s_awready`` is high when ``pwr.hold`` is low, the AW FIFO has room, a write transaction
entry is free and both ordering tables accept the ID:

- an atomic needs its ID unused on both channels: no read ordering table entry, no write
  ordering table entry and no B of that ID waiting in the B register; an atomic with read
  data also needs a free read ordering table entry;
- any other write waits while an atomic holds its ID on either channel.

While an atomic is offered (``s_awvalid`` high, ``AWATOP`` not 0), whether or not it is
accepted in that cycle, the port holds an AR whose ``ARID`` equals ``AWID``; while the
offered atomic returns data (``AWATOP[5]`` = 1) it also holds an AR that
needs a free read ordering table entry. So an AR of the atomic's ID cannot pass the lookup
before the atomic's entry is visible, and an AR and an atomic accepted in the same cycle take
different entries (the AR joins the valid entry of its own ID, the atomic takes a free one).
The hold is decided from ``s_awvalid``, ``s_awatop`` and the compare of ``s_arid`` with
``s_awid``, not from the atomic's acceptance, which depends on the lookups of ``AWID`` in
both ordering tables: no path runs from those lookups to ``s_arready``. It is conservative:
an AR is held for as long as such an atomic waits on AW, and an AR of the atomic's ID then
waits behind it. The atomic's ID stays in use until its B has been taken and, for an
atomic that returns data, its RLAST has been taken (:doc:`ordering`, atomics
use their ID on both channels).

W collector
~~~~~~~~~~~

W beats belong to the AW at the AW FIFO head (``s_wready`` is low while the FIFO is empty;
W before its AW waits). The collector walks that burst line by line with the same line
geometry as the read splitter and frames the burst by ``AWLEN`` (``WLAST`` is not used).
Each beat's strobes are ANDed with the byte lanes its address and ``AWSIZE`` make active
(from the beat's address to the end of its ``AWSIZE`` container; for FIXED the first beat's
lanes on every beat), then the beat is merged into the line buffer at its lanes. For an
atomic the whole container of each beat is taken, since its flit's ``strb`` is defined as
the outbound data's bytes. The beat that completes a line moves the line into the candidate
register as one write, exclusive write or atomic line request: the header (``line_req_t``,
``wdb_idx`` zero, ``full_line`` when all 64 strobes are set) and beside it the line's write
data (``line_wdata_t``: ``strb`` and ``data``, bytes without strobe zero in ``data``),
while the next line already collects behind it. A FIXED exclusive write forms one line of
all its beats, merged in order (a later beat's strobed bytes over an earlier one's). A line-completing beat waits (``s_wready`` low) only while the candidate
register is full and not taken in that cycle. A dropped transaction consumes its beats and
forms no line, except that an illegal atomic with read data leaves a candidate without a
flit, which only takes a read slot answered SLVERR.

Atomic and exclusive flits
~~~~~~~~~~~~~~~~~~~~~~~~~~

An atomic is one flit: ``op`` ``OP_ATOMIC``, ``atop`` = ``AWATOP``, ``size`` = log2 of the
outbound size (``AWSIZE`` + log2(``AWLEN`` + 1)), ``byte_first`` = ``AWADDR[5:0]``,
``byte_last`` = ``byte_first`` + inbound size - 1 (half the outbound size for
AtomicCompare); its operands travel in the request's write data: ``wdata.strb`` the
outbound container, ``wdata.data`` the outbound data at its byte lanes. An atomic
holds a write slot, and a read slot if it returns data; its R beats are
``max(1, inbound size / bus bytes)`` beats of bus width from the slot, starting at the
beat that holds ``AWADDR`` and wrapping inside the inbound value, with ``RID`` = ``AWID``.
Exclusive flits are plain reads and writes with ``op`` ``OP_EXCL_READ`` or
``OP_EXCL_WRITE``; the B of an exclusive write starts as EXOKAY and takes the worst of it
and the bank's response (OKAY when the monitor was not armed).

**Decision (exclusives, FIXED bursts).** The AMBA AXI Protocol Specification, section A7.2.4
(exclusive access restrictions), requires of an exclusive access: an address aligned to the
total number of bytes (burst length x size), a total that is a power of two of at most
128 bytes, and at most 16 beats; it places no restriction on the burst type, and the bytes
to be monitored are given by the burst length and size. A FIXED exclusive with more than one
beat is therefore a legal exclusive, and the port treats it as one when it meets those rules
and its monitored block (the aligned block of the total size, which holds the bytes every
beat addresses) lies in one line, i.e. a total of at most 64 bytes; with a larger total it
fails like any exclusive wider than a line (OKAY, nothing armed or written). Because the
monitor's granule is a line and every beat addresses the same bytes, the port sends a legal
FIXED exclusive as one line request, not one per beat: a read is one ``OP_EXCL_READ`` whose
read slot returns every beat from that one read (one snapshot, armed once), and a write is
one ``OP_EXCL_WRITE`` of all its beats merged in order, which the bank performs or refuses
as a whole. One request per beat would let a failed later beat follow a performed earlier
one (the first successful exclusive write disarms the line), writing part of a transaction
that answers OKAY. INCR and WRAP exclusives are unchanged (one line request, touching one
line).

Write ordering table, write transactions and slots
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each accepted AW takes a write transaction entry (``CFG.wslots_per_port`` of them) holding
its line count, done count, merged response and a W-complete flag; the write ordering table
(``CFG.ids_tracked`` entries) links each ID's transactions in AW order and marks atomics.
The response starts as SLVERR for unsupported bursts and illegal atomics, OKAY for a failed
exclusive and EXOKAY for an exclusive write.

Lines are counted as the W collector forms them, in the same cycle as the last W beat for
the last line, so a transaction is never seen complete before its last line is counted. A
granted write line candidate takes the lowest free write slot, which holds its transaction
index and goes into the flit's ``wslot``. Each write done frees its slot, counts one line of
its transaction and merges its response (DECERR over SLVERR over OKAY; EXOKAY only if both
are EXOKAY). A write slot frees at its line's write done, not at the burst's B, so a burst
longer than the write slots streams as its lines complete.

B scheduler
~~~~~~~~~~~

A transaction is complete when its last W beat has been taken and every line is done. Each
cycle a round-robin arbiter over the ordering table picks one ID whose head transaction is
complete and loads its B into the B register (when empty or being taken); the transaction
and its chain position are released then. B responses of one ID thus keep AW order, and
different IDs may pass each other.

Request arbiter and request register
------------------------------------

The read and the write line candidates take turns (round robin) for the one request register
behind ``req_o``. A candidate is eligible when everything it takes in the granting cycle is
free: the request register (empty or being taken), unless it carries no flit; a read slot
for reads, error answers and atomics with read data (two free slots for the write side, see
the deadlock hazard above); a write slot for write flits. The slots are allocated and the
flit, with ``rslot`` and ``wslot`` filled in, is loaded into the request register in the
granting cycle, and for a write-side flit its write data into the register's write data
part. ``req_o.valid``, ``req_o.flit`` and ``req_o.wdata`` come from the register and are held
until ``req_o.ready``; ``req_o.wdata`` is loaded only with a flit that has write data
(``op_has_wdata``) and is don't-care beside other flits.

Coherence (ACE)
---------------

The rules are those of :doc:`snoop` (Coherent ports and the protocol subset, Ordering and
deadlock freedom); its section Port implementation records the choices. Ports 0 to
``CFG.coh_ports`` - 1 instantiate ``gib_port_trk`` and ``gib_port_snp``; the other ports drive
the snoop outputs zero, hold ``snp_req_i.ready`` low and ignore the ACE inputs.

Ports of ``gib_port`` for coherence (every port has them): inputs ``s_arsnoop[3:0]``,
``s_ardomain[1:0]``, ``s_arbar[1:0]``, ``s_awsnoop[2:0]``, ``s_awdomain[1:0]``,
``s_awbar[1:0]``, ``s_rack``, ``s_wack``; output ``s_rresp_coh[1:0]`` (RRESP[3:2]); AC
(``s_acvalid``, ``s_acready``, ``s_acaddr[39:0]``, ``s_acsnoop[3:0]``, ``s_acprot[2:0]``), CR
(``s_crvalid``, ``s_crready``, ``s_crresp[4:0]``), CD (``s_cdvalid``, ``s_cdready``,
``s_cddata[DW-1:0]``, ``s_cdpoison[DW/64-1:0]``, ``s_cdlast``); ``gib_snp_req_if.dst
snp_req_i`` from the snoop crossbar, ``gib_snp_rsp_if.src snp_rsp_o`` to it; input ``coh_en``
(registered configuration: ``SNP_CTRL.EN`` of the port, or on a port at or above
``CFG.coh_ports`` the OR of every enable).

Decode
~~~~~~

The AR and AW stages decode the coherence kind combinationally beside the burst decode
(``ar_coh_dec``, ``aw_coh_dec`` of ``gib_port_pkg``) while ``coh_en`` is set on a coherent
port, or give the channel's kind on a port that is not coherent while ``coh_en`` (there: some
port enabled) is set (``COH_READ_ONCE`` on AR, ``COH_WRITE_UNIQUE`` on AW, exclusives and
atomics included); the kind travels in the descriptor to every line request of the burst
(``line_req_t.coh``). Kinds outside the subset and constraint violations join the
unsupported bursts: ``err`` on the read side (one slot answered SLVERR), ``drop`` with SLVERR
on the write side. A shareable ``AxLOCK`` is cleared before the exclusive decode.

- Dataless reads: the splitter offers one line request for the first beat's bytes; the slot
  metadata gives one beat, ``last``, and ``zero`` (the beat takes zero data, the response of
  the returned half).
- Evict (``nodata`` in the write descriptor): ``s_wready`` stays low while it is at the AW
  FIFO head; the W collector loads its line request (zero strobes, kind ``COH_EVICT``) into
  the candidate register as soon as the register is free, counts its line and its last "W"
  for the write transaction in that cycle and pops it. A refused Evict is popped the same way
  with no candidate. W beats therefore always belong to the AW at the head.
- RRESP[3:2]: the slot metadata's ``shared`` bit rides with each beat through the beat
  register and the R FIFO to ``s_rresp_coh``.

Tracking reads, RACK and deadlock freedom
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``s_arready`` is also ANDed with the acceptance rule of :doc:`snoop` (Deadlock freedom): a
tracking read needs its ``ARID`` without an ordering table entry (the read ordering table's
lookup, so also no atomic with read data of that ID), no outstanding read of more than one
line request (a counter in ``gib_port_trk``, up at the AR handshake, down when the burst's
RLAST is taken; the AR stage's ``multi`` is INCR crossing a line, WRAP above a line or FIXED
of several beats, from a 7-bit sum so that the path into ``s_arready`` stays short) and a free tracking table entry, which it takes at the handshake; a read of
more than one line request needs every table entry free. The slot metadata carries the
tracking flag, the table entry and the multi-line flag to the release FIFO, so the RLAST
handshake of a read reports them in R order (``rdone_*``) to ``gib_port_trk``: the completion
queue (8 entries), popped by ``s_rack``. An atomic's RLAST is not reported, since an atomic
needs no RACK: the released ordering table entry is marked atomic, and no read shares an
entry with an atomic. A popped tracking read marks its entry, and the RACK register
sends one marked entry at a time as a ``SNP_RSP_RACK`` flit and frees it when taken. The R
scheduler starts a new burst only while ``start_ok`` (from the queue's count, a register) says
the queue has room (snoop chapter, Port implementation); with the enable clear ``start_ok`` is
always high and R timing is unchanged.

Snoop channels
~~~~~~~~~~~~~~

``gib_port_snp`` is a five-state sequence (idle, AC, CR, CD, response) over the head of a
two-entry snoop queue. ACVALID, CRREADY and CDREADY are decoded from the state register. CD
beats go into a line register of ``LINE_BITS / DW`` beats of ``DW`` bits (flops with an enable
per beat, a few wide entries allowed in flops) at the beat counter, the poison bits beside
them; the response flit and data are built from these registers and the queue head and held
until taken. The ``snp_rsp_o`` arbiter locks its choice while the flit waits, so ``valid``,
``flit`` and ``data`` are stable until ``ready``; when both sources wait it alternates. Timing:
snoop flit taken in cycle *k*, ACVALID in *k* + 2; CR without data in *j*, response valid in
*j* + 1; last CD beat in *j*, response valid in *j* + 1.

The coherence logic is verified by the top-level snoop filter tests with the L1 models
(:doc:`testplan`, Snoop filter), and its rules by the bound checker ``gib_port_coh_chk``.

.. list-table:: Coherence structures (per coherent port)
   :header-rows: 1
   :widths: 40 15 15 30

   * - Structure
     - main
     - smallest
     - Set by
   * - Tracking table entries (line address each)
     - 4
     - 2
     - ``CFG.snp_trk_per_port``
   * - Completion queue (read acknowledges)
     - 8 x 3 bits
     - 8 x 3 bits
     - ``RACK_DEPTH`` of ``gib_port_pkg``
   * - Snoop queue
     - 2
     - 2
     - fixed
   * - Snoop line register (flops)
     - 512 + 8 bits
     - 512 + 8 bits
     - fixed

Power: hold, busy, inflight and wake
------------------------------------

- ``pwr.hold`` holds ``s_arready`` and ``s_awready`` low; accepted transactions complete,
  including their W beats, R beats and B. ``s_arready`` and ``s_awready`` are ANDed with NOT
  ``pwr.hold``, so the hold applies in the cycle it is high.
- ``pwr.busy`` is high while ``s_arvalid`` or ``s_awvalid`` is high or any accepted
  transaction is in the port: an AR or AW FIFO entry, a burst being split or collected, a
  candidate, the request register, a read ordering table entry (until RLAST is taken), a busy
  read or write slot, a write transaction or a B waiting in the B register.
- ``pwr.inflight`` is ``pwr.busy`` without its ``s_arvalid`` and ``s_awvalid`` terms: the
  OR of the register outputs listed above (AR and AW FIFO occupancy, the splitter's and the
  W collector's state, the candidates, the request register, read ordering table entries,
  busy slots, write transactions, the B register). An AR or AW taken at an edge has its
  FIFO entry and ordering table entry from that edge, so ``inflight`` is high from the cycle
  after the handshake; the read ordering table entry is freed by the edge that takes the
  last R beat and the write transaction by the edge that takes the B, so ``inflight`` is
  high up to the cycle of that handshake and low in the next one if nothing else is open.
  It has no path from the AXI inputs. The power and quiesce controller waits for it before
  it accepts a quiescence request (:doc:`power`, Quiesce sequence); the bound checker
  ``gib_port_pwr_chk`` compares it with a count of the transactions seen on the AXI pins.
- ``pwr.wake[b]`` is combinational from registers only: high for bank *b* while an AR or AW
  waits behind its FIFO's head with its first line in bank *b*, while the read splitter
  offers or the W collector collects a line of bank *b*, and while the W collector's
  candidate register or the request register holds a flit for bank *b*. It is therefore high
  from cycle 1 after the AR or AW handshake until the flit leaves, as ``gib_pwr_port_if``
  requires. It is not raised in the handshake cycle itself: that would put a path from the
  AXI address inputs through the ordering table lookups to ``wake``, which the 500 MHz
  budget of an input-to-output path does not allow.

Latency and throughput
----------------------

.. list-table::
   :header-rows: 1
   :widths: 44 20 36

   * - Path
     - Cycles
     - Budget (:doc:`architecture`, read-hit latency budget)
   * - AR handshake (cycle 0) to ``req_o.valid``
     - 2 (cycle 2)
     - port 2 cycles
   * - ``rd_ret_i.valid`` (cycle *k*) to ``s_rvalid``, burst at the head of its ID
       (bypass into the beat register)
     - 1 (cycle *k* + 1)
     - port 1 cycle
   * - Beat emitted from the slot RAM (read in cycle *j*) to ``s_rvalid``
     - 1 (cycle *j* + 1)
     - none stated
   * - Last write done of a complete burst (cycle *k*) to ``s_bvalid``
     - 2 (cycle *k* + 2)
     - none stated
   * - Last W beat of a line (cycle *k*) to write line candidate valid
     - 1 (cycle *k* + 1)
     - none stated

The port's share of the ten-cycle read-hit budget is thus 2 + 1 cycles. Throughput: one line
request a cycle into ``req_o`` (reads and writes share it), one read return transfer of 256
bits a cycle, one R beat a cycle with no idle cycle between bursts whose first lines have
returned, one W beat a cycle, one B a cycle. A 128-bit port needs one line every four cycles
(0.25 lines a cycle) for the hit-bandwidth target, and the port's 32 read slots exceed the
24 lines a port needs so that the ports do not limit the miss-bandwidth target
(:doc:`architecture`).

These figures are checked by ``port_timing`` and ``port_timing_client`` (``tb_gib_port``:
AR handshake to line request by cycle 2, ``wake`` in cycle 1, return to first R beat in one
cycle, back-to-back bursts of one and of several IDs without a bubble) and, for the whole
read-hit path, by ``top_perf_hit_latency`` (see :doc:`testplan`), which measured 10 cycles
from AR handshake to first R beat for every port and bank of the main configuration (seed 1),
meeting the target of at most 10.

Timing at 500 MHz was checked by synthesizing the port alone in the main configuration
(``make synth-unit UNIT=port CONFIG=datacenter_nvme``: ASAP7, before placement, 30 % of the
cycle as delay on every input and output), with the slot RAM on four ``fakeregfile_64x64``
macros: 37,912 cells of which 5,630 flops. Every path meets 2 ns at the slow corner, with a
worst setup slack of 40 ps on the input-to-output path from ``s_awid`` through the write
ordering table lookup to ``s_awready`` (the input-to-output paths have 800 ps);
``s_arid`` to ``s_arready`` has 64 ps. The R scheduler's paths from ``rd_ret_i`` through the
bypass choice to the slot chain links have 145 ps: the slot data's write decode and its
slots-to-beat multiplexer are inside the RAM, off those paths, and the RAM's read address is
chosen from registers only. Worst hold slack is 47 ps at the fast corner. In the smallest
configuration (``CONFIG=dramless_client``) the port synthesizes to 39,975 cells of which
7,714 flops with the slot RAM in flops (the wrapper's earlier 4,096-bit flop limit), with
305 ps of setup slack; with the 511-bit limit the port comes to 20,205 cells and 3,421
flops on six register-file macros (make synth-unit UNIT=port CONFIG=dramless_client). No path runs from
``s_awid`` through the AW lookups to ``s_arready``, since the AR hold for an offered atomic
is decided without them (see AW acceptance). The figures are before placement; the layout
flow gives the final word.

Assertions
----------

Bound checkers in ``dv/assert/port/``:

- ``gib_port_chk`` (bound to ``gib_port``): AXI handshake stability on AR, AW, W, R and B;
  R bursts not interleaved; ``req_o`` held until ready; ``rd_ret_i.ready`` and
  ``wr_done_i.ready`` always high; request arbiter grant one-hot; a read slot allocation
  takes a free slot, a return lands in a busy slot on a half not yet received, a write slot
  allocation takes a free slot and a write done frees a busy one; ordering table counters
  never wrap; AXI-level ID rule: no AR accepted while an atomic of its ID is outstanding
  or in the cycle one is accepted, no non-atomic AW accepted while an atomic of its ID is
  outstanding, no atomic accepted while its ID has an outstanding read or write.
- ``gib_port_ar_chk``, ``gib_port_aw_chk``, ``gib_port_wcol_chk``, ``gib_port_rob_chk`` and
  ``gib_port_btrk_chk`` (bound to the submodules): hold blocks AR and AW; candidates held
  stable until taken; lines of one or more beats within the burst; write strobes only inside
  the flit's byte range, atomic strobes exactly the outbound container, data zero outside
  the strobes (all taken from the candidate's write data), ``full_line`` exactly when all
  64 strobes are set; ``req_o.wdata`` held with the flit until taken and known beside a
  flit with write data, ``wdb_idx`` zero; ordering table lookups
  one-hot (one entry per ID); an AR claim and an atomic claim in one cycle name different
  entries, and no AR claim is made of an offered atomic's ID, nor of a free entry while an
  atomic with read data is offered; the release FIFO never overflows; the R scheduler works
  only on a valid entry, and at most one ID starts by bypass, its head slot being the
  return's; a beat taken from the slot RAM was read in its emission cycle at its own
  ``{slot, half}``, already written (fill bit set) and not being written in that cycle; every
  beat uses a half that its line request returns (or the slot is an error answer); the
  beat register always finds room in the R FIFO; a write done belongs to a valid transaction
  and to a line formed for it and not yet done; a B is loaded only for a complete
  transaction.

- ``gib_port_coh_chk`` (bound to ``gib_port``, active on the coherent ports): AC held with a
  stable payload until ACREADY, CR and CD (the master's) and ``snp_req_i`` and ``snp_rsp_o``
  held stable until ready; ACSNOOP one of the two snoops, ACADDR line aligned, ACPROT 0; no
  CR without an AC it answers; CD beats only after a CR with DataTransfer, a line of them
  with CDLAST on the last; at most one WACK per B taken and, while a tracking read is
  outstanding, one RACK per read completed (a master without an L1 may tie RACK high,
  :doc:`integration`; the port ignores a RACK with no completed read waiting); the completion
  queue's occupancy equals the reads (AR) completed on the pins and not yet acknowledged, an
  atomic's R data not counted, with an atomic with R data accepted only while its ID has no
  read outstanding and a read not while an atomic of its ID waits for its RLAST; from
  an independent count on the pins, a tracking read accepted only with no read of its ID
  outstanding, no multi-line read outstanding and fewer than ``CFG.snp_trk_per_port``
  tracking reads unreleased, a multi-line read only with none; the table's occupancy equals
  the tracking reads accepted and not yet released by their RACK flit; no transaction
  constraint violation offered (off with ``+ace_illegal_ok``).
- ``gib_port_trk_chk`` (bound to ``gib_port_trk``): the completion queue never takes a read
  while full, a table entry is claimed only while one is free, only entries in use wait for
  their RACK flit, and the RACK flit is held on its entry, which stays in use, until taken.

The FIFOs, arbiters, priority encoders and the slot RAM inside the port carry the common
cells' own bound checkers.
