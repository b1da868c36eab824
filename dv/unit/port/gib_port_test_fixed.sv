// gib_port_test_fixed: FIXED bursts.
//
// Function: FIXED reads and writes of 1 to 16 beats, every size, aligned and unaligned start,
//   with random strobes on every lane (the port masks each beat to the lanes of the burst's
//   address and size, the same on every beat), checked against the specification's one flit per
//   beat (Interfaces: narrow, unaligned and FIXED bursts), each read beat from its own flit.
// Latency, handshakes: none (test sequencing).
class gib_port_test_fixed extends gib_port_test;
  function new(gib_port_tb_env e);
    super.new(e);
    name = "fixed";
  endfunction

  virtual task run();
    longint base;
    base = 64'h0000_0055_0000_0000;
    for (int s = 0; s <= bus_size(); s++) begin
      for (int len = 0; len < 16; len += 3) begin
        env.master.issue(mk_read(8'(s), base + s * 64 + len, len, s, 0));
        env.master.issue(mk_read(8'(s), base + s * 64 + 16, len, s, 0));
        env.master.issue(mk_write(8'(8 + s), base + 1024 + s * 64 + len, len, s, 0, 0));
        env.master.issue(mk_write(8'(8 + s), base + 1024 + s * 64 + 32, len, s, 0, 1));
      end
    end
    issue_and_wait();
  endtask
endclass
