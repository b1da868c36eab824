Request and response crossbars
==============================

.. contents::
   :local:
   :depth: 2

This chapter is the microarchitecture of the request crossbar ``gib_req_xbar`` and the
response crossbar ``gib_rsp_xbar`` (``rtl/xbar/``). Their port lists and the interfaces
they join are in :doc:`interfaces`; the order they keep is in :doc:`ordering` (Per-port,
per-bank flit order through the crossbar); their share of the read-hit budget is in
:doc:`architecture` (Read-hit latency budget: request crossbar one cycle, response
crossbar none).

Request crossbar
----------------

Structure
~~~~~~~~~

.. code-block:: text

   port p head flit (port output register) --+--> bank_of(line_addr) == b ? --> req[b][p]
                                              |
   prefetch request --> prefetch flit --------+
                                              v
   per bank b:  req[b][*] --> gib_wrr_arbiter (port_weight) --> grant[b][*]
                credit counter b (bank_queue_depth credits) --> avail, count
                prefetch take: pf for bank b, no req[b][*], count >= 2
                one-hot select (grant & avail, pf take) --> AND-OR mux --> bank input
                register b --> bank_req_o[b].valid/flit; bank_req_o[b].credit --> counter b
   port ready p = OR over b of grant[b][p] & avail[b]

**Bank select.** Each port presents one flit at a time from its output register
(``gib_line_req_if``, valid/ready). The crossbar computes its bank with
``gib_pkg::bank_of`` (the XOR fold of the line address onto the bank bits, see
:doc:`architecture`, Address fields and the bank hash) and raises the request of that
port at that bank only.

**Arbitration per bank.** Every bank has its own ``gib_wrr_arbiter`` over the ports, with
the weights ``cfg.regs.port_weight`` (a weight of 0 acts as 1). The granted port keeps the
grant for up to ``max(1, weight)`` consecutive flits, then the pointer moves on; with
every port requesting one bank, port *i* gets ``max(1, w_i) / sum max(1, w_j)`` of that
bank's flits and no port starves. The arbiter advances only in a cycle in which the bank
holds a credit, that is when the granted flit actually leaves, so a port that wins while
the bank has no credit keeps its turn.

**Credits.** One ``gib_credit_counter`` per bank starts at ``CFG.bank_queue_depth``
credits after reset (main 8, smallest 4). A flit leaves for bank *b* only while
``avail[b]`` (count above zero) and spends one credit; each one-cycle ``credit`` pulse of
the bank returns one. The bank never backpressures combinationally: a flit sent always
finds room in the bank's input queue (:doc:`interfaces`, Bank request).

**Prefetch requests.** The prefetch request (``gib_pf_req_if``) is served for its bank
only in a cycle in which no port requests that bank and the bank's counter holds two
credits or more, so one queue entry is always left for a demand flit and prefetches take
the lowest priority. The crossbar forms the bank flit itself: ``op`` = ``OP_PREFETCH``,
the line address, partition and insertion level of the request, ``no_prefetch`` = 1,
``read_alloc`` = 1, ``byte_first`` = 0, ``byte_last`` = 63, every other field zero (no
port, slot or strobe). ``pf_req_i.ready`` is combinational from the prefetch's bank, the
port requests and that bank's credit count.

**Bank input register.** Per bank, a one-hot select (the granted port while a credit is
held, or the prefetch) drives a ``gib_onehot_mux`` into the bank input register. Its valid
bit is reset; its payload register has an enable only. ``bank_req_o[b].valid`` is high for
one cycle per flit sent.

Latency and timing
~~~~~~~~~~~~~~~~~~

A port flit valid and granted in cycle *k* is in the bank input register, and
``bank_req_o.valid`` is high, in cycle *k* + 1. Each bank moves one flit a cycle,
independently of the others, so up to ``CFG.num_banks`` flits leave a cycle.

The path of the cycle starts at the ports' output registers and ends at the bank input
registers: the bank hash (an XOR tree of 17 inputs per bank bit in the main
configuration), a comparison with the bank number, the weighted round-robin grant of at
most eight ports, the credit check and an AND-OR mux of seven sources. ``port_req_i.ready``
is combinational on the same path back to the port, which uses it to advance its output
register.

Ordering and blocking
~~~~~~~~~~~~~~~~~~~~~

The crossbar only ever takes a port's head flit, and each bank has one queue, so flits
from one port to one bank reach the bank in the order the port sent them. A head flit
that targets a bank without credit, or loses the arbitration there, waits and blocks that
port's later flits to other banks. This head-of-line blocking is accepted: the port sends
its line requests one a cycle in order anyway, and passing the head would need per-bank
queues in every port and an ordering check between them. The prefetch request is blocked
the same way: the prefetcher presents one request at a time (valid/ready), so a prefetch
for a bank that ports keep busy waits until that bank has a free cycle.

Parameters
~~~~~~~~~~

``cfg_check`` is called at elaboration; a queue of fewer than two entries is illegal,
since a prefetch needs two credits. The credit counters are ``$clog2(bank_queue_depth +
1)`` bits wide.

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
input registers: no flit is stored in it. For each port it has one round-robin arbiter
over the banks for read returns (``gib_rd_ret_if``) and one for write done
(``gib_wr_done_if``). A bank whose head return targets port *p* (``flit.port``) requests
at *p* only; the port's grant is the bank's ``ready``. A bank that loses sees ``ready``
low and presents the same flit again in the next cycle; every requesting bank is served
within ``CFG.num_banks`` grants of its port.

The port side has no ready in effect: a port allocated a read slot or write slot before
its request left, so it takes every return in the cycle it is valid and holds ``ready``
high. The crossbar relies on that and its bound checker asserts it.

**Halves kept together.** A read return is two transfers, half 0 then half 1. After a
port has granted half 0 of a bank's return, the next cycle's arbitration for that port is
restricted to that bank while the bank requests the port, so the two halves reach the
port in consecutive cycles and half 1 never waits behind another bank's return. The lock
lasts one transfer; the round-robin bound above still holds (a bank's turn is at most two
transfers long).

Latency and timing
~~~~~~~~~~~~~~~~~~

``port_rd_o.valid`` and ``port_wr_o.valid`` are high in the same cycle as the granted
bank's ``valid`` (zero cycles in the read-hit budget). The path starts at the bank output
registers and ends in the port's reorder buffer and R output register: a comparison of
the 3-bit port field, a round-robin grant over at most four banks, and an AND-OR mux of
four 270-bit read returns. The only registers are the arbiters' pointers and the
half-lock (valid bit and bank index per port), all reset.

Assertions and tests
--------------------

``gib_req_xbar_chk`` (``dv/assert/xbar/``, bound to every instance) keeps its own credit
model per bank (flits received by the bank minus credits returned) and checks that it
stays within 0 and the queue depth, that a flit is sent only with a credit and that the
crossbar's counter agrees with the model; one-hot grants within the requests; port and
prefetch flits valid and stable until taken; a prefetch taken only with no port request
for its bank and two free credits by the model; the prefetch flit's fields; a port flit
taken in cycle *k* in its bank's input register in cycle *k* + 1, unchanged; every bank
flit addressed to that bank.

``gib_rsp_xbar_chk`` checks per port one-hot grants within the banks that target the
port; a bank granted by at most one port; a return that is not taken stays valid and
stable; port-side ready high at all times; the port's output equal to the granted bank's
flit in the same cycle and addressed to that port.

The unit tests (``tb_gib_req_xbar``, ``tb_gib_rsp_xbar``; ``make test-one T=req_xbar``,
``T=rsp_xbar`` and their ``_client`` variants; directed request-crossbar tests
``req_xbar_wrr``, ``req_xbar_starve``, ``req_xbar_pf``, ``req_xbar_credit`` and
``req_xbar_order``, each in both configurations) drive random and directed traffic
against bank and port models and check the bank hash, weighted shares, credits, prefetch
rules, per-port-per-bank order, response routing and the halves kept together.
