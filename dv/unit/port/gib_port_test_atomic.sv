// gib_port_test_atomic: AXI5 atomics of every type, size, endianness and alignment.
//
// Function: AtomicStore and AtomicLoad with every operation and both endiannesses at 1, 2, 4 and
//   8 bytes, AtomicSwap at every size, AtomicCompare at 2 to 32 bytes with the compare value in
//   the lower and in the upper half of the container (multi-beat INCR or WRAP where the outbound
//   data is wider than the bus), at several offsets of a line. Checks the flit (OP_ATOMIC, atop,
//   size, byte range, strobes of the container, operands at their byte lanes), the R beats of
//   those with read data (the original bytes at the target) and B; one atomic with an injected
//   SLVERR granule on its return and one with SLVERR on its write done.
// Latency, handshakes: none (test sequencing).
class gib_port_test_atomic extends gib_port_test;
  function new(gib_port_tb_env e);
    super.new(e);
    name = "atomic";
  endfunction

  virtual task run();
    longint         base;
    int unsigned    n;
    int unsigned    outb;
    gib_port_tb_txn t;
    base = 64'h0000_0088_0000_0000;
    n    = 0;
    for (int kind = 1; kind <= 2; kind++) begin
      for (int op = 0; op < 8; op++) begin
        for (int e = 0; e < 2; e++) begin
          for (int sz = 0; sz < 4; sz++) begin
            outb = 1 << sz;
            env.master.issue(
                mk_atomic(
                8'(n % 8), base + n * 64, kind, e, op, outb, ((n * 8) % (64 / outb)) * outb));
            n++;
          end
        end
      end
    end
    for (int sz = 0; sz < 4; sz++) begin
      outb = 1 << sz;
      for (int k = 0; k < 3; k++) begin
        env.master.issue(mk_atomic(
                         8'(n % 8), base + n * 64, 3, 0, 0, outb, k * 24 % 64 & ~(outb - 1)));
        n++;
      end
    end
    for (int sz = 1; sz <= 5; sz++) begin
      outb = 1 << sz;
      for (int k = 0; k < 64 / (outb / 2); k += ((outb >= 16) ? 1 : 3)) begin
        env.master.issue(mk_atomic(8'(n % 8), base + n * 64, 4, 0, 0, outb, k * (outb / 2)));
        n++;
      end
    end
    issue_and_wait();
    // error responses on an atomic's return and write done
    env.bank.rd_err[(base+64'h10_0000+16)>>4] = gib_pkg::RESP_SLVERR;
    env.master.issue(mk_atomic(8'h70, base + 64'h10_0000, 2, 0, 0, 4, 16));
    env.bank.wr_err[(base+64'h10_0040)>>6] = gib_pkg::RESP_SLVERR;
    env.master.issue(mk_atomic(8'h71, base + 64'h10_0040, 4, 0, 0, 8, 4));
    env.master.issue(mk_atomic(8'h72, base + 64'h10_0040, 1, 0, 0, 4, 8));
    issue_and_wait();
    // an atomic between reads and writes of its ID: the port orders them
    t = mk_read(8'h73, base + 64'h20_0000, 7, bus_size(), 1);
    env.master.issue(t);
    env.master.issue(mk_atomic(8'h73, base + 64'h20_0000, 3, 0, 0, 8, 8));
    env.master.issue(mk_write(8'h73, base + 64'h20_0000, 3, bus_size(), 1, 1));
    env.master.issue(mk_read(8'h73, base + 64'h20_0040, 0, bus_size(), 1));
    issue_and_wait();
  endtask
endclass
