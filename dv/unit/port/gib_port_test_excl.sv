// gib_port_test_excl: exclusive reads and writes.
//
// Function: legal exclusive reads and writes of every power-of-two size from 1 to 64 bytes,
//   aligned to their size, in one or more beats (one OP_EXCL_READ / OP_EXCL_WRITE flit; EXOKAY on
//   R from the bank's EXOKAY return; EXOKAY or OKAY on B as the bank answers); exclusives that
//   break the rules (unaligned, three beats, more than 16 beats, 128 bytes over two lines) are
//   served as plain reads (OP_READ, OKAY) or completed by the port with OKAY and no flit.
// Latency, handshakes: none (test sequencing).
class gib_port_test_excl extends gib_port_test;
  function new(gib_port_tb_env e);
    super.new(e);
    name = "excl";
  endfunction

  function void excl_pair(logic [7:0] id, longint a, int unsigned len, int unsigned size);
    gib_port_tb_txn t;
    t      = mk_read(id, a, len, size, 1);
    t.lock = 1'b1;
    env.master.issue(t);
    t      = mk_write(id, a, len, size, 1, 1);
    t.lock = 1'b1;
    env.master.issue(t);
  endfunction

  virtual task run();
    longint      base;
    int unsigned n;
    base = 64'h0000_0099_0000_0000;
    n    = 0;
    for (int total = 1; total <= 64; total *= 2) begin
      for (int k = 0; k < 3; k++) begin
        if (total <= cfg.bus_bytes) begin
          excl_pair(8'(n), base + n * 64 + (k * total * 5) % 64 / total * total, 0,
                    gib_port_tb_model::log2i(total));
        end else begin
          excl_pair(8'(n), base + n * 64 + (k * total) % 64, total / cfg.bus_bytes - 1, bus_size());
        end
        n++;
      end
    end
    issue_and_wait();
    env.bank.excl_okay = 1'b1;
    excl_pair(8'h40, base + 64'h1000, 0, 2);
    excl_pair(8'h41, base + 64'h1040, 64 / cfg.bus_bytes - 1, bus_size());
    issue_and_wait();
    env.bank.excl_okay = 1'b0;
    // exclusives that break the rules
    excl_pair(8'h50, base + 64'h2002, 0, 2);  // unaligned
    excl_pair(8'h51, base + 64'h2040, 2, 0);  // three beats: not a power of two
    excl_pair(8'h52, base + 64'h2080, 16, 0);  // 17 beats
    excl_pair(8'h53, base + 64'h2100, 128 / cfg.bus_bytes - 1, bus_size());  // two lines
    excl_pair(8'h54, base + 64'h2204, 1, 2);  // 8 bytes at offset 4: not aligned to the total
    issue_and_wait();
  endtask
endclass
