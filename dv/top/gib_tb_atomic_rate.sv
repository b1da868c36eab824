// gib_tb_atomic_rate: counters of the atomic rate probe (gib_tb_atomic_rate_probe) for one
//   watched bank, read by the atomic throughput test.
//
// Function: static counters updated by the probe bound to every gib_bank: the probe cycle of
//   every performed atomic of the watched bank (D2 with ex_exec, Atomics and exclusives unit,
//   Pipeline and timing) and its port, T3 passes of atomic flits (performed or replayed),
//   locks taken, cycles with a demand flit waiting in the bank's input queue, and backlog
//   cycles: cycles in which at least one atomic flit is waiting to start in the bank (in its
//   input queue, its replay queue, or T1 to T3 of its pipeline up to the T3 that takes its lock
//   or answers it). record enables the lists of cycles and ports.
// Latency, handshakes: none.
class gib_tb_atomic_rate;
  static int unsigned watch_bank = 0;
  static bit record = 1'b0;
  static longint exec_cyc[$];  // probe cycle of each performed atomic (record on)
  static longint exec_bl[$];  // backlog cycles counted up to each performed atomic (record on)
  static int unsigned exec_port[$];  // its port
  static longint t3_passes = 0;  // T3 passes of atomic flits, replays included
  static longint locks = 0;  // lock entries taken (ACT_ATOMIC at T3)
  static longint nq_busy = 0;  // cycles with a demand flit in the input queue
  static longint cycles = 0;  // probe cycles
  static longint backlog = 0;  // backlog cycles (at least one atomic waiting to start)
  static longint waiting = 0;  // atomic flits waiting to start now
endclass
