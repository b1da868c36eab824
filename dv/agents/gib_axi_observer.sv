// gib_axi_observer: listener of AXI agent and memory slave events (base class, no action).
//
// Function: a scoreboard or reference model extends this class and overrides the calls it
//   needs; the agents call them in the cycle the event is sampled (t = testbench cycle).
//   write_start: a write was taken from the queue (its data may take effect from now on);
//   write_done: its B handshake; read_addr: AR handshake; read_beat: one R handshake;
//   read_done: the last R beat. mem_read/mem_write: the memory slave answered a whole burst.
// Latency, handshakes: none.
class gib_axi_observer;
  virtual function void write_start(gib_axi_txn t, longint cyc);
  endfunction
  virtual function void write_done(gib_axi_txn t, longint cyc);
  endfunction
  virtual function void read_addr(gib_axi_txn t, longint cyc);
  endfunction
  virtual function void read_beat(gib_axi_txn t, int unsigned beat, longint cyc);
  endfunction
  virtual function void read_done(gib_axi_txn t, longint cyc);
  endfunction
  virtual function void mem_read(gib_axi_txn t, longint cyc);
  endfunction
  virtual function void mem_write(gib_axi_txn t, longint cyc);
  endfunction
endclass
