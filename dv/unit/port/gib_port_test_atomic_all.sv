// gib_port_test_atomic_all: every legal atomic at every size, endianness and aligned offset.
//
// Function: AtomicStore and AtomicLoad at 1, 2, 4 and 8 bytes, little- and big-endian, at every
//   offset of a line aligned to the size, the operation stepping through all eight with the
//   offset (so every operation meets every size and both endiannesses); AtomicSwap at every size
//   and aligned offset; AtomicCompare at 2 to 32 bytes at every offset aligned to half its size
//   (compare value in the lower or the upper half; multi-beat INCR or WRAP where the outbound
//   data is wider than the bus). Checked: the flit (OP_ATOMIC, atop, size, byte range,
//   container strobes, operands at their lanes), R beats of those with read data, B, and the
//   atomic ID rule. Some atomics get SLVERR or DECERR on their return granule or SLVERR on their
//   write done; random R and B backpressure.
// Latency, handshakes: none (test sequencing).
class gib_port_test_atomic_all extends gib_port_test;
  int unsigned n;
  longint      base;

  function new(gib_port_tb_env e);
    super.new(e);
    name = "atomic_all";
  endfunction

  // One atomic on a line of its own, with an injected error on about one in nine. Strobes are
  // set on every lane of the outbound container and at random on the lanes outside it, which
  // carry no part of the atomic (the flit's strobes are the container's whatever the master
  // drives there).
  function void one(int unsigned kind, bit big_endian, int unsigned op, int unsigned outb,
                    int unsigned off);
    longint         la;
    int unsigned    cb;
    gib_port_tb_txn t;
    la = base + longint'(n) * 64;
    case (n % 9)
      3:       env.bank.rd_err[(la+off)>>4] = gib_pkg::RESP_SLVERR;
      5:       env.bank.rd_err[(la+off)>>4] = gib_pkg::RESP_DECERR;
      7:       env.bank.wr_err[la>>6] = gib_pkg::RESP_SLVERR;
      default: ;
    endcase
    t = mk_atomic(8'(n % 12), la, kind, big_endian, op, outb, off);
    if (outb < cfg.bus_bytes) begin
      cb = (off & ~(outb - 1)) % cfg.bus_bytes;
      for (int unsigned ln = 0; ln < cfg.bus_bytes; ln++) begin
        if (ln < cb || ln >= cb + outb) t.wstrb[0][ln] = 1'(gib_port_tb_cfg::rnd());
      end
    end
    env.master.issue(t);
    n++;
  endfunction

  virtual task run();
    int unsigned outb;
    int unsigned k;
    base = 64'h0000_0089_0000_0000;
    n    = 0;
    // AtomicStore (kind 1) and AtomicLoad (kind 2)
    for (int kind = 1; kind <= 2; kind++) begin
      for (int e = 0; e < 2; e++) begin
        for (int sz = 0; sz < 4; sz++) begin
          outb = 1 << sz;
          k    = 0;
          for (int off = 0; off < 64; off += outb) begin
            one(kind, e[0], k % 8, outb, off);
            k++;
          end
        end
        issue_and_wait();
      end
    end
    // AtomicSwap
    for (int sz = 0; sz < 4; sz++) begin
      outb = 1 << sz;
      for (int off = 0; off < 64; off += outb) one(3, 1'b0, 0, outb, off);
    end
    issue_and_wait();
    // AtomicCompare
    for (int sz = 1; sz <= 5; sz++) begin
      outb = 1 << sz;
      for (int off = 0; off < 64; off += outb / 2) one(4, 1'b0, 0, outb, off);
    end
    issue_and_wait();
  endtask
endclass
