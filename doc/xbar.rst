Request and response crossbars
==============================

.. contents::
   :local:
   :depth: 2

This chapter is the microarchitecture of the request crossbar ``gib_req_xbar``, the
response crossbar ``gib_rsp_xbar`` and the snoop crossbar ``gib_snp_xbar`` (``rtl/xbar/``). Their port lists and the interfaces
they join are in :doc:`interfaces`; the order they keep is in :doc:`ordering` (Per-port,
per-bank flit order through the crossbar); their share of the read-hit budget is in
:doc:`architecture` (Read-hit latency budget: request crossbar one cycle, response
crossbar none).

Request crossbar
----------------

Structure
~~~~~~~~~

.. code-block:: text

   port p head flit and wdata (port output register) --+--> bank_of(line_addr) == b ?
                                                        |    op_has_wdata(op) ? --> has_wd[p]
                                                        +--> queue (p, b): head flits
                                                        |    without write data not sent
   prefetch request --> prefetch flit ------------------+    (PBQ_DEPTH = 2 headers)
                                                        v
   per port p, bank b: candidate = queue (p, b) head, else the head flit if for bank b
                valid[b][p], has_wd[b][p] = !queue (p, b) valid & has_wd[p]
   per bank b:  req[b][p] = valid[b][p] & (!has_wd[b][p] | wd_avail[b])
                req[b][*] --> gib_wrr_arbiter (port_weight) --> grant[b][*]
                request credit counter b (bank_queue_depth) --> avail, count
                write data credit counter b (wdb_entries)   --> wd_avail
                prefetch take: pf for bank b, no valid[b][*], count >= 2
                one-hot select (grant & avail, pf take) --> AND-OR mux --> header register b
                port select (grant & avail) --> AND-OR mux of wdata --> wdata register b
                --> bank_req_o[b].valid/flit/wdata
                bank_req_o[b].credit --> counter b; bank_req_o[b].wd_credit --> wd counter b
   port ready p = head flit sent (its queue empty, grant[b][p] & avail[b])
                  | head flit queued (no write data, queue (p, bank) not full)

**Bank select.** Each port presents one flit at a time from its output register
(``gib_line_req_if``, valid/ready): the ``line_req_t`` header and, for an operation with
write data (``gib_pkg::op_has_wdata``: ``OP_WRITE``, ``OP_EXCL_WRITE``, ``OP_ATOMIC``), the
line's ``line_wdata_t`` (512 data bits and 64 strobes) beside it in the same transfer. The
crossbar computes the bank with ``gib_pkg::bank_of`` (the XOR fold of the line address onto
the bank bits, see :doc:`architecture`, Address fields and the bank hash); the port's head
flit is a *candidate* at that bank only, unless the port's queue for that bank holds
flits (below), whose head is then the port's candidate there.

**Per-port bank queues.** Per port and bank, a queue of ``PBQ_DEPTH`` = 2 headers
(``gib_fifo``, flops; no write data). A port's head flit without write data that its bank
does not send in that cycle moves into its queue (port and bank) while that queue has room
(registered count), and the port is ready for its next flit; a head flit for a bank whose
queue holds flits joins behind them. A bank takes a port's flits from the queue while it
holds any, and the port's head flit for it only with the queue empty, so flits from one port
to one bank leave in the order the port presented them (:doc:`ordering`, Per-port, per-bank
flit order through the crossbar). A head flit with write data is never queued (its line
data would need a line register per port and bank: 24 x 576 flops in the main
configuration): it leaves from the port's output register, only while its queue is empty,
and while it waits (for a data credit, a request credit or its turn) it still blocks the
port's later flits. Queues hold 24 x 2 headers in the main configuration and 4 x 2 in the
smallest.

**Arbitration per bank.** Every bank has its own ``gib_wrr_arbiter`` over the ports, with
the weights ``cfg.regs.port_weight`` (a weight of 0 acts as 1). A port *requests* the bank
if its head flit is valid there and either needs no write data credit (a read or exclusive
read) or the bank holds at least one write data credit. The granted port keeps the grant
for up to ``max(1, weight)`` consecutive flits, then the pointer moves on; with every port
requesting one bank, port *i* gets ``max(1, w_i) / sum max(1, w_j)`` of that bank's flits
and no port starves. The arbiter advances only in a cycle in which the bank holds a request
credit, that is when the granted flit actually leaves, so a port that wins while the bank
has no request credit keeps its turn.

**Decision (a write without a data credit does not compete).** A head write whose bank has
no write data credit is masked out of that bank's requests, so the arbiter grants another
port, and reads to the bank proceed while the write waits. The alternative, granting the
write and holding the bank until a data credit returns, would let one port's write stall
every other port's reads to that bank for as long as the bank takes to free a write data
buffer entry (a write's read-modify-write or an MSHR merge). A write that waits for a data
credit keeps its place in the round: the pointer moves only on grants, and writes compete
with each other under the same weights whenever a data credit is held. A masked write still
blocks its own port's later flits (head-of-line, see Ordering and blocking below).

**Credits.** Two ``gib_credit_counter`` per bank, both reset to their pool:

- request credits, ``CFG.bank_queue_depth`` (main 8, smallest 4): one per entry of the
  bank's input queue; every flit spends one; each one-cycle ``credit`` pulse returns one;
- write data credits, ``CFG.wdb_entries`` (main 16, smallest 4): one per entry of the bank's
  write data buffer; a flit with write data spends one as well; each one-cycle ``wd_credit``
  pulse returns one.

A flit leaves for bank *b* (from a queue or a port's head) only while the request counter
is above zero and, if it has
write data, the write data counter is above zero (the latter is already part of the
request, above); in that cycle it spends one credit of each pool it needs. A read spends
no write data credit. Prefetches have no write data and spend request credits only. The
bank never backpressures combinationally: a flit sent always finds room in the bank's
input queue and, with write data, a free write data buffer entry (:doc:`interfaces`, Bank
request). The write data counter is ``$clog2(wdb_entries + 1)`` bits wide.

**Prefetch requests.** The prefetch request (``gib_pf_req_if``) is served for its bank
only in a cycle in which no port has a candidate at that bank (a queued flit, or a head
flit; a write that waits for a data credit counts, so a prefetch never takes a queue entry ahead of a waiting
demand write) and the bank's request counter holds two credits or more, so one queue entry
is always left for a demand flit and prefetches take the lowest priority. The crossbar forms
the bank flit itself: ``op`` = ``OP_PREFETCH``, the line address, partition and insertion
level of the request, ``no_prefetch`` = 1, ``read_alloc`` = 1, ``byte_first`` = 0,
``byte_last`` = 63, every other field zero (no port, slot or write data buffer index); it
carries no write data. ``pf_req_i.ready`` is combinational from the prefetch's bank, the
port valid flags and that bank's credit count.

**Bank input register.** Per bank, a one-hot select (the granted port while a request
credit is held, or the prefetch) drives a ``gib_onehot_mux`` of the candidates (per port,
the queue head or the head flit) into the header register; the
same port select (without the prefetch) drives a second ``gib_onehot_mux`` of the ports'
``line_wdata_t`` into the write data register. The valid bit is reset; the header register
has an enable (any flit sent), the write data register an enable of its own (a flit with
write data sent), so reads do not toggle the 576 write data flops. For a flit without
write data ``bank_req_o.wdata`` holds the last write's data and is don't-care.
``bank_req_o[b].valid`` is high for one cycle per flit sent.

**Decision (write data crosses once, in one register stage).** The write data register is
the only place the crossbar holds write data: 576 bits per bank (main 4 x 576 = 2,304
flops, smallest 2 x 576). The bank writes it into its write data buffer (a RAM) in the
cycle it arrives and from then on carries only ``wdb_idx``. There is no queue of write data
in the crossbar; a port's write data stays in the port's output register until its flit is
taken.

Latency and timing
~~~~~~~~~~~~~~~~~~

A port flit valid and granted in cycle *k* (its queue empty) is in the bank input register,
with its write data, and ``bank_req_o.valid`` is high, in cycle *k* + 1, as before the
queues: a flit is queued only when it would have waited at the port. Each bank moves one
flit a cycle, independently of the others, so up to ``CFG.num_banks`` flits leave a cycle.

The path of the cycle starts at the ports' output registers and ends at the bank input
registers: the bank hash (an XOR tree of 17 inputs per bank bit in the main
configuration), a comparison with the bank number, the weighted round-robin grant of at
most eight ports, the request credit check and an AND-OR mux of seven header sources (six
write data sources). ``port_req_i.ready`` is combinational on the same path back to the
port, which uses it to advance its output register; the port's ``s_wready`` depends on it
through the write collector (a known timing risk of the design, see :doc:`port`).

**Decision (ready chain).** The write data credit adds nothing in series on that path:
``op_has_wdata`` is decoded from the port's output register and the write data credit
state is a register (``count != 0``), so the mask is one AND gate at each arbiter request
input, computed in parallel with the bank hash comparison it meets there. The write data
muxes and registers hang off the same select as the header and are not on the ready path.
Synthesis of the unit in the main configuration (``make synth-unit UNIT=req_xbar
CONFIG=datacenter_nvme``, ASAP7, before placement) has this path as the worst: from a
port's line address input to another port's ``ready`` output (about 710 ps of logic
between the unit flow's 600 ps input and output delays), with +91.2 ps setup slack at
the slow corner (18,956 cells, no macro); hold slack +106.9 ps (slow) and +52.0 ps
(fast), setup slack +459.7 ps at the fast corner. Those figures are of the crossbar
before the per-port bank queues and were not measured again: the queues add a 2:1 select
(queue head or port flit) in front of each bank's header mux, and a read's ready becomes
"sent, or its queue not full" (a registered count), which shortens the ready path for
reads; a write's ready is still its grant.

Ordering and blocking
~~~~~~~~~~~~~~~~~~~~~

Flits from one port to one bank reach the bank in the order the port sent them, with
their write data: the per-port bank queue is first-in first-out and always goes before the
port's head flit for its bank. A head flit without write data that targets a bank without
a request credit, or that loses the arbitration there, moves into its queue and the port's
later flits to other banks go on (``req_xbar_hol``: with one bank taking no flits and a
read for it waiting, the port's reads to another bank arrive at one a cycle); a third such
flit for one bank while two wait blocks the port again, and a head flit with write data
that waits (no data credit, no request credit, lost arbitration, or flits of its queue
ahead) blocks the port's later flits as before. Under sustained overload of one bank the
queues only delay the block: a port's flits to the slow bank still leave at that bank's
share. The prefetch request is blocked the same way: the prefetcher presents one request at
a time (valid/ready), so a prefetch for a bank that ports keep busy waits until that bank
has a free cycle.

Parameters
~~~~~~~~~~

``cfg_check`` is called at elaboration; a queue of fewer than two entries is illegal,
since a prefetch needs two credits, and ``wdb_entries`` must be a power of two from 2 to
``MAX_WDB`` (16). The credit counters are ``$clog2(bank_queue_depth + 1)`` and
``$clog2(wdb_entries + 1)`` bits wide.

Response crossbar
-----------------

Structure
~~~~~~~~~

.. code-block:: text

   bank b read return (bank output register, valid/ready) --> port field == p ? --> rd_req[p][b]
   per port p:  half-lock (locked bank alone competes while it requests p)
                gib_rr_arbiter over the banks --> rd_grant[p][*] --> AND-OR mux --> port_rd_o[p]
                gib_rr_arbiter over the banks --> wr_grant[p][*] --> AND-OR mux --> port_wr_o[p]
   bank ready b = OR over p of grant[p][b]

The response crossbar is combinational between the banks' output registers and the ports'
input registers: no flit is stored in it. Its requests are registered: each bank drives
``valid`` and the flit from the registers of its read output queue (and write done output
queue), so the arbitration sees registers only, and a bank uses ``ready`` only to advance
that queue, never to choose its next RAM read (:doc:`bank`, Response buffers). For each port it has one round-robin arbiter
over the banks for read returns (``gib_rd_ret_if``) and one for write done
(``gib_wr_done_if``). A bank whose head return targets port *p* (``flit.port``) requests
at *p* only; the port's grant is the bank's ``ready``. A bank that loses sees ``ready``
low and presents the same flit again in the next cycle; every requesting bank is served
within ``CFG.num_banks`` grants of its port.

The port side has no ready in effect: a port allocated a read slot or write slot before
its request left, so it takes every return in the cycle it is valid and holds ``ready``
high. The crossbar relies on that and its bound checker asserts it.

**Halves kept together.** A read return is one transfer per half line that its request
uses (:doc:`interfaces`, Read return, Decision (halves returned)): one transfer, marked
``last``, or two (the half of the first beat, then the other, ``last`` on the second). After
a port has granted a transfer that is not its line's last, the next cycle's arbitration for
that port is restricted to that bank while the bank requests the port, so the two halves
reach the port in consecutive cycles and the second never waits behind another bank's
return. The lock lasts one
transfer and is set only by ``last`` low, so a bank sending single-transfer returns to one
port gets no lock and takes its round-robin turns; the round-robin bound above still holds
(a bank's turn is at most two transfers long).

Latency and timing
~~~~~~~~~~~~~~~~~~

``port_rd_o.valid`` and ``port_wr_o.valid`` are high in the same cycle as the granted
bank's ``valid`` (zero cycles in the read-hit budget). The path starts at the bank output
registers and ends in the port's reorder buffer and R output register: a comparison of
the 3-bit port field, a round-robin grant over at most four banks, and an AND-OR mux of
four 271-bit read returns. The only registers are the arbiters' pointers and the
half-lock (valid bit and bank index per port), all reset.

**Decision (bank ready).** The ready to a bank is the grant of the bank's registered
request (one round-robin arbiter over at most four banks per port), not a register or a
credit as the architecture's section 4 asks of a valid/ready pair across a crossbar. A
registered ready or a credit needs storage on the port side of the arbitration: a register
stage of returns in the crossbar costs one cycle of the ten-cycle read-hit budget, which the
design meets with no cycle to spare (``top_perf_hit_latency``: 10 cycles); a ready computed a
cycle ahead needs each bank's next head, which depends on the D2 read hit entering the
output queue, behind the SECDED correction, so that path would run from the bank's ECC
through the crossbar's arbitration. The grant reaches only the output queue's head pointer
and head register in the bank, never its RAM read (the read-ahead decides from registered
occupancy, :doc:`bank`, Response buffers), so no path runs from one unit's state through
the crossbar into another unit's RAM pins.

Assertions and tests
--------------------

``gib_req_xbar_chk`` (``dv/assert/xbar/``, bound to every instance) keeps its own model
of both credit pools per bank (flits received by the bank minus ``credit`` pulses, within 0
and the queue depth; flits with write data received minus ``wd_credit`` pulses, within 0
and ``wdb_entries``) and checks that a flit is sent only with a request credit, a flit with
write data only with a write data credit too, that no credit of either kind comes back for
nothing and that both of the crossbar's counters agree with the models; that a candidate
write requests only while its bank holds a data credit and that a read candidate (queued or
a port's head) at a bank with a request credit is never held back (a flit leaves that
cycle); one-hot grants within the requests; port and prefetch flits, and a port's write
data, valid and stable until taken; a head read whose queue has room taken; a prefetch
taken only with no candidate for its bank and two free credits by the model; the prefetch
flit's fields; a port flit sent at once in cycle *k* in its bank's input register in cycle
*k* + 1, unchanged, with its write data if it has any; the flits of each port reaching each
bank in the port's order (a model queue per port and bank); every bank flit addressed to
that bank.

``gib_rsp_xbar_chk`` checks per port one-hot grants within the banks that target the
port; a bank granted by at most one port; a return that is not taken stays valid and
stable; port-side ready high at all times; the port's output equal to the granted bank's
flit in the same cycle and addressed to that port.

The unit tests (``tb_gib_req_xbar``, ``tb_gib_rsp_xbar``; ``make test-one T=req_xbar``,
``T=rsp_xbar`` and their ``_client`` variants; directed request-crossbar tests
``req_xbar_wrr``, ``req_xbar_starve``, ``req_xbar_pf``, ``req_xbar_credit``,
``req_xbar_order``, ``req_xbar_wdcredit`` and ``req_xbar_hol``, each in both configurations)
drive random and directed traffic against bank and port models and check the bank hash,
weighted shares, both kinds of credits, prefetch rules, per-port-per-bank order with the
write data, the per-port bank queues (a read taken exactly while its queue has room, at
most two waiting per port and bank), response routing and the halves kept together (read
returns of one half and of two). ``req_xbar_hol`` blocks one bank and checks that a
port's reads to another bank pass its read waiting for the blocked one. The bank model returns a write data credit
when it takes a write from its input queue, unless a test withholds it; the test
``req_xbar_wdcredit`` withholds a bank's data credits while one port sends reads and the
others writes to it: exactly ``wdb_entries`` writes pass, the reads keep flowing, each
credit handed out lets exactly one more write through.

Snoop crossbar
--------------

``gib_snp_xbar`` carries the snoop filter's traffic (:doc:`snoop`): snoop requests from the
banks to the coherent ports 0 to *C* - 1 (*C* = ``CFG.coh_ports``: main 4, smallest 1), and
snoop responses and read acknowledges (RACK) from those ports back to the banks. It shares
no queue, register, arbiter or wire with the request and response crossbars, so no snoop
flit ever waits behind a line request or a read return, and no line request behind a snoop
(:doc:`snoop`, Ordering and deadlock freedom).

Structure
~~~~~~~~~

.. code-block:: text

   down:  bank b snp_req_o (valid/ready) --> flit.port == c ? --> queue (b, c), 2 x snp_req_t
          bank ready b = AND over c of (queue (b, c) not full)          (registered count)
          per port c: gib_snp_xbar_sel over the banks' queues (b, c) --> port_req_o[c]
   up:    port c snp_rsp_o (valid/ready) --> response register c (header; line data only
          with CRRESP.DataTransfer)          port ready c = register c empty (registered)
          per bank b: gib_snp_xbar_sel over the registers c with flit.bank == b
          --> bank_rsp_o[b] (the bank's ready is high at all times)

**Interfaces.** ``gib_snp_req_if.dst bank_req_i [NB]``, ``gib_snp_req_if.src port_req_o
[C]``, ``gib_snp_rsp_if.dst port_rsp_i [C]``, ``gib_snp_rsp_if.src bank_rsp_o [NB]``
(:doc:`interfaces`). The down direction routes by ``snp_req_t.port`` (the target coherent
port), the up direction by ``snp_rsp_t.bank`` (the bank whose entry waits: for a RACK,
``bank_of`` of the line, which the port computes). Ports at or above *C* have no snoop path;
the top ties their snoop interfaces idle (:doc:`integration`).

**Down: queues per bank and port.** Each bank has one queue of ``SNPQ_DEPTH`` = 2 flits
(``gib_fifo``, flops) per coherent port; a flit taken from the bank goes into the queue of
its target port. The bank's ``ready`` is high while every one of its queues has room: a
function of the queues' registered counts only, never of the flit on the bank's output or
of any port's ``ready``, as the architecture asks of a valid/ready pair across a crossbar.
A bank sends one flit a cycle; two entries per queue let a port that takes one flit a cycle
from one bank do so without a bubble (with one entry the queue would be full, and the bank
held, in every other cycle). With queues per port, a port that holds its snoop channel off
delays only the flits for it, until one of its queues of that bank is full (two waiting),
and then that bank's further flits. Queues: *NB* x *C* x 2 entries of ``snp_req_t`` (42
bits): 32 in the main configuration, 4 in the smallest.

**Up: one response register per port.** A response (or RACK) taken from port *c* is held
in that port's register until its bank takes it. The header is loaded at every take; the
512 data flops only for a snoop response with ``CRRESP.DataTransfer``, so RACKs and
responses without data do not toggle them (with other flits ``bank_rsp_o.data`` holds older
data and is don't-care). The port's ``ready`` is "the register is empty", a register
output. A port therefore hands over at most one response every two cycles (take in cycle
*k*, delivered in *k* + 1, ``ready`` high again in *k* + 2). That is enough: a RACK follows
a whole-line read of at least four R beats (main; eight in the smallest configuration), and
a snoop response follows a snoop, which a bank sends to a port at most once per entry. A
register of 55 header and 512 data bits per coherent port: 4 line-wide entries in flops in
the main configuration, 1 in the smallest, a few wide entries as the architecture's storage
rule allows.

**Selection (gib_snp_xbar_sel).** Each output (a port's snoop request, a bank's response)
has a ``gib_rr_arbiter`` over its inputs and a ``gib_onehot_mux``. The arbiter's pointer
moves past an input only when that input is taken, so every waiting input is taken within
*N* transfers of its output (*N* = ``CFG.num_banks`` for a port, *C* for a bank). An output
offered and not taken (``ready`` low) is held: in the next cycle only the held input
competes, so the output stays valid with the same flit until taken, as ``gib_snp_req_if``
requires, even when an input of higher priority becomes valid meanwhile. Toward the banks
``ready`` is high at all times (a bank always takes a response: its entry is waiting for
it), so a response never waits once granted; the crossbar still honours ``ready`` and the
bound checker asserts it high.

**Order.** Snoops from one bank to one port arrive in the order the bank sent them (one
first-in first-out queue per bank and port). Responses have no order to keep: each names its
bank entry (snoop responses) or line (RACK), and a port has at most one in the crossbar at a
time. A RACK and the snoop response of another entry of the same bank from the same port
cannot overtake each other for the same reason.

Latency and timing
~~~~~~~~~~~~~~~~~~

One cycle each way, plus the cycles a flit loses arbitration: a bank flit taken at the edge
that ends cycle *k* is on ``port_req_o`` in cycle *k* + 1; a port response taken at the edge
that ends cycle *k* is on ``bank_rsp_o`` in cycle *k* + 1, and the bank takes it there.
Throughput: one flit a cycle per port downward and per bank upward, one response every two
cycles per port upward (by construction; not measured by a test). The paths of a cycle start
at registers (the queues' heads and counts, the response registers, the hold bits and
pointers) and end at the ports' and banks' input registers: a compare of the 3-bit port or
2-bit bank field, a round-robin grant over at most four inputs and a 4:1 AND-OR mux of 42
(down) or 567 (up) bits. No ready reaches a ready: ``bank_req_i.ready`` and
``port_rsp_i.ready`` depend on no input of the same cycle.

Parameters
~~~~~~~~~~

``cfg_check`` is called at elaboration, and *C* must be at most ``MAX_COH`` (4) and
``CFG.num_ports``. ``SNPQ_DEPTH`` is a local parameter (2).

Assertions and tests
~~~~~~~~~~~~~~~~~~~~

``gib_snp_xbar_chk`` (bound to every instance) checks, down: a bank flit not taken stays
valid and stable, names a coherent port and its own bank; the bank's ``ready`` is the AND of
its queues' room; a model of each queue's occupancy (pushes minus pops, within 0 and the
depth) agrees with the queue and no queue is popped empty; each port's offer not taken stays
valid and stable and names that port; each port's output is valid exactly while a queue
holds a flit for it; the flits of each bank reach each port in order (a model queue per bank
and port). Up: a port response not taken stays valid and stable, names its own port and an
existing bank; the port's ``ready`` is high exactly while its register is empty; bank-side
``ready`` is high at all times; each response reaches the bank it names exactly once, with
its header and, with DataTransfer, its data; a bank's output is valid exactly while a
register holds a response for it. ``gib_snp_xbar_sel_chk`` (bound to every selector): a
one-hot take of a valid input only in a cycle the output is taken; output valid exactly while
an input is; the output is the granted input's word; an offer not taken stays with the same
input and word; a held input is still valid; an input waits at most *N* - 1 transfers of
others.

The crossbar is verified at the top level (the snoop filter tests, :doc:`testplan`), which
bind both checkers to the instance in ``gib_l2c_top``.
