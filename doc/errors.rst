Errors
======

.. contents::
   :local:
   :depth: 1

Error table
-----------

Every 64-bit data word is stored with eight check bits of a (72,64) Hsiao SECDED code;
every tag entry carries one even-parity bit. The table gives, for each error case, what
the requester sees, what the cache does, what is logged, which counter counts it and
whether it raises the interrupt by default.

.. list-table::
   :header-rows: 1
   :widths: 17 25 28 12 18

   * - Case
     - Response to the requester
     - Action in the cache
     - Log and counter (``err_kind_e``)
     - Interrupt (reset enable)
   * - Correctable data error (one bit in a word)
     - Corrected data, OKAY
     - Corrected word rewritten into the data RAM by a scrub step, which re-reads,
       corrects and rewrites the line in one pass under the same-set hazard (so a write between the
       detection and the scrub is kept); room in the scrub register is reserved at T3, so
       no scrub is skipped. A victim or maintenance read writes
       the corrected data back to memory
     - ``ERR_ECC_CORRECTED``; corrected counter
     - status bit, enable 0
   * - Uncorrectable, clean line
     - None visible: the request is served from a fresh copy (OKAY), or gets the memory's
       error if that fetch fails; a line that an L1 held dirty is served from the L1's data
       (SLVERR only if the back-invalidation times out, as for any snoop)
     - Line invalidated; the request becomes a miss and re-fetches the line. A line that an
       L1 may hold is back-invalidated first (:doc:`snoop`, Snoop and grant entries,
       Refetch): the way is invalidated after the update pass, or, when an L1 passed dirty
       data, keeps that data (written whole, dirty) and the request is served from it
     - ``ERR_ECC_UNCORR``; uncorrectable counter
     - see note 1
   * - Uncorrectable, dirty line
     - SLVERR on every 128-bit response that holds the word (other beats OKAY with their
       data); an atomic or a partial write into the word gets SLVERR and writes nothing
       into it
     - Word poisoned in place by the same kind of step as a scrub; line stays valid and
       dirty
     - ``ERR_ECC_UNCORR``; uncorrectable counter
     - yes, enable 1
   * - Uncorrectable word in a dirty victim (eviction or clean)
     - None (the evicting request proceeds)
     - Line written back with the word's ``WUSER`` poison bit set and its uncorrected
       data
     - ``ERR_ECC_UNCORR_VICT``; victim uncorrectable counter
     - yes, enable 1
   * - Tag parity error
     - None directly: the lookup is treated as a miss in that way; an exclusive write whose
       lookup meets the error fails (OKAY, nothing written)
     - Entry invalidated (rewritten invalid with good parity), whatever its directory entry
       holds; a dirty line in that entry is lost; the bank's dirty count is marked suspect
       (note 2); every exclusive monitor entry of the bank whose line is in the failing set
       is disarmed (:doc:`atomic`, Exclusive monitor); L1 copies of the line are no longer
       tracked (note 3)
     - ``ERR_TAG_PARITY`` with the failing set and way; tag parity counter
     - yes, enable 1
   * - Memory read error (``RRESP`` SLVERR or DECERR on any beat of a fill)
     - Every merged target gets the error: reads the fill's code (SLVERR or DECERR) on
       every beat; writes SLVERR on B; an atomic waiting on its own fetch SLVERR on R
       and B; a tracking read of the snoop filter waiting for the fill of its line (its
       own fetch, or a pending fill it found) the fill's code on every beat, with no grant
       and no directory entry (:doc:`snoop`, Decisions at T3); an exclusive read is armed
       as usual
     - Line not installed; the reserved way stays invalid; merged write bytes discarded
     - ``ERR_MEM_READ``; memory read counter
     - status bit, enable 0
   * - Memory write error (``BRESP`` SLVERR or DECERR on a writeback)
     - None (the writeback has no requester)
     - Victim entry freed; the line's data is lost
     - ``ERR_MEM_WRITE``; memory write counter
     - yes, enable 1
   * - Exclusive write not armed
     - OKAY (not EXOKAY) on B
     - No byte written; monitor unchanged
     - not logged, not counted
     - no
   * - Illegal atomic (size, alignment, burst shape, reserved ``AWATOP``, ``AWLOCK``
       set)
     - SLVERR on B and, for AtomicLoad, AtomicSwap and AtomicCompare, on the R beats
       (data zero)
     - No write; W beats accepted and discarded; the port answers without a flit
     - not logged
     - no

Note 1. ``err_event_t`` does not say whether the line was dirty, so the register block
cannot tell the first two uncorrectable cases apart. **Decision:** until the event carries
that information, both raise the uncorrectable status bit (enable 1 at reset), so software
also sees an interrupt for a clean line that was re-fetched transparently; the log holds
the same fields for both.

Note 2. **Decision:** the dirty bit of an entry that fails parity cannot be trusted, so the
bank cannot keep its dirty-line count exact. After a tag parity error the bank reports
``clean`` low until a whole-bank sweep has recounted the dirty lines: a clean, invalidate
or clean-invalidate sweep of the bank during which no line was made dirty in a set it had
finished and no cache-as-RAM window was active, and which left no line for lockdown, ends
with no dirty line in the tags, and the count restarts at 0 (:doc:`bank`, Events, status
and power). While a window is active no sweep recounts, so the bank stays not clean until a
sweep after the windows' release. Quiesce never skips a sweep that a lost count would have needed; a
clean-first quiesce runs its whole-cache clean at most once (:doc:`power`), and with the
ports held that sweep is such a recount.

Note 3. The line's address is lost with its tag, so the bank cannot back-invalidate the L1
copies of a line whose directory entry is not empty (:doc:`snoop`, Bank implementation, Tag
parity error): those copies are no longer tracked, and a later write of the line by another
agent does not reach them. The error is always reported: logged with the set and way,
counted, and ``ERR_TAG_PARITY`` raises the interrupt (enable 1 at reset). Software must treat
``ERR_TAG_PARITY`` as a loss of coherence for that set: have every core clean and invalidate
its L1 copies of the lines that map to that set of that bank (by address, or its whole L1)
before those lines are shared again. A WriteBack of such a copy finds no unique holder and
writes nothing (:doc:`snoop`, Decisions at T3), so the data of a copy an L1 held dirty is
lost too, as a dirty line of the cache is.

**Decision (error detail rules).**

- Every uncorrectable decode of a dirty word is logged and counted, including reads of a
  word poisoned earlier (its syndrome equals ``ECC_POISON_MASK``, which tells software
  that it is a known poisoned word).
- A read-modify-write never re-encodes a word that decoded uncorrectable with fresh check
  bits unless every byte of that word is overwritten: such a word is written back
  poisoned. A write that overwrites all eight bytes of a poisoned word clears the poison.
- One access reports at most one error event: the most severe kind, for the lowest
  failing word (or way, for parity). All failing ways of a set are invalidated.
- A failing tag entry is logged with the line address of the lookup that found it (its
  set is the failing set), its way, word 0 and syndrome 0.
- Memory errors are logged with the line address kept per ID in the memory interface's
  ledger, the bank taken from the ID and way 0.
- A maintenance operation reports ``done.error`` for uncorrectable words it met. Write
  responses of the writebacks it started arrive after its done, so memory write errors
  are reported only through ``ERR_MEM_WRITE``.
- A prefetch whose fill fails is logged and counted like any memory read error; it has no
  requester.

Requests the IP does not support
--------------------------------

The AMBA AXI Protocol Specification forbids the following requests or leaves their result
undefined. The cache answers each one deterministically so that a faulty master cannot
hang a port or corrupt another transaction. Each one is also an assertion failure of the
testbench's AXI protocol checker.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Request
     - Decision
   * - WRAP burst with a length other than 2, 4, 8 or 16, or a start address not
       aligned to ``AxSIZE``
     - SLVERR for the whole transaction: reads return ``AxLEN+1`` beats of zero data
       with SLVERR and ``RLAST`` on the last; writes accept every W beat, write nothing
       and return SLVERR on B. No line request is sent.
   * - ``AxBURST`` = 3 (reserved)
     - As above: SLVERR, no access.
   * - ``AxSIZE`` wider than the port's data bus
     - As above: SLVERR, no access.
   * - Burst crossing a 4 KiB boundary
     - Served as addressed: the line split does not depend on pages, and an INCR burst
       continues into the next page (modulo 2^40). The prefetcher's page limit applies to
       the page of each line as a trigger.
   * - Exclusive access that spans more than one line or breaks the AXI exclusive rules
       (size not a power of two, unaligned, more than 16 beats)
     - Never succeeds: a read is served as a plain read with OKAY and arms nothing; a
       write writes nothing and returns OKAY.
   * - Atomic with ``AWLOCK`` set or a reserved ``AWATOP``
     - Illegal atomic: SLVERR, no write (table above).
   * - ``WLAST`` on the wrong beat
     - The port frames W by ``AWLEN`` and ignores ``WLAST``.
   * - Write strobes set outside the active byte lanes of a narrow or unaligned beat
     - The port masks them to the active lanes.
   * - ``AxCACHE`` non-modifiable or non-bufferable, any ``AxPROT``
     - Served as normal cacheable memory; only ``ARCACHE[2]`` (read allocate) is used.

Local completion uses the port's normal slots, so the response keeps its place in the
per-ID order: the port marks the request's read slots (zero data, SLVERR) or write slot
(SLVERR) complete itself.

Logs, counters and the interrupt
--------------------------------

**Decision.** The register block keeps:

- two error logs, one for ECC and tag errors (kinds 0 to 3), one for memory errors
  (kinds 4 and 5). Each holds the first event since software last cleared it (kind, bank,
  line address, way, word, syndrome), a valid bit and an overflow bit set when another
  event of its class arrives while it is valid;
- one 32-bit saturating counter per ``err_kind_e`` value, cleared by software;
- an interrupt status bit per ``err_kind_e`` value (write one to clear), a raw status
  (before enable) and an enable bit; ``irq`` is the OR of status AND enable,
  synchronised into ``pclk``. The enables reset to 1 for ``ERR_ECC_UNCORR``,
  ``ERR_ECC_UNCORR_VICT``, ``ERR_TAG_PARITY`` and ``ERR_MEM_WRITE`` and to 0 for
  ``ERR_ECC_CORRECTED`` and ``ERR_MEM_READ``. Maintenance completion has its own status
  and enable bit (enable 0 at reset).

Error events reach the register block on ``gib_err_if`` (one per bank, one from the
memory interface). A source queues its events in a FIFO of four; a full FIFO drops the
new event, which is then neither logged nor counted (the event struct has no field to
report the loss); the testbench's checkers flag every such drop.

Poison encoding
---------------

A poisoned word is stored as

.. code-block:: text

   codeword = { secded_check(data) XOR ECC_POISON_MASK , data }     ECC_POISON_MASK = 8'b0000_0011

where ``data`` is the word's uncorrected contents and ``secded_check`` the encoder's check
bits. Its syndrome (recomputed check XOR stored check) is therefore exactly
``ECC_POISON_MASK``: non-zero with even weight. Every column of the Hsiao parity-check
matrix has odd weight, so a single-bit error always gives an odd-weight syndrome, and the
decoder reports any non-zero even-weight syndrome as uncorrectable, whatever the data.
Poison is therefore sticky: every read of the word reports it until a write covers all of
its bytes.

On a writeback the poison travels as ``WUSER``: ``wb_t.poison[w]`` for word *w* of the
line, driven on ``m_wuser`` with the beat (bit *j* of ``m_wuser`` for the word on lanes
``[64j+63:64j]``). The master's R channel carries no poison, so the poison survives a
writeback only if the memory keeps it. **Decision (integration requirement):** the DRAM
controller stores the poison with the data and answers a later read of a poisoned word
with SLVERR, which the cache turns into a memory read error for the requesters; the
testbench memory model does exactly that. A line that was cleaned with a poisoned word
stays valid and clean in the cache holding the poisoned word; a read of it is an
uncorrectable error on a clean line, so the line is re-fetched and the memory's SLVERR
reaches the requester.

The syndrome of poison equals that of a genuine double error in check bits 0 and 1; the
cache treats such an error as poisoned data, which is the same outcome (uncorrectable,
logged, SLVERR on a dirty line, re-fetch on a clean one).
