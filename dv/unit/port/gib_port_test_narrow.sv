// gib_port_test_narrow: narrow and unaligned INCR transfers, strobes and AxUSER/AxCACHE fields.
//
// Function: every size below the bus from every byte offset of a bus word, across line ends;
//   write strobes set on inactive lanes (masked by the port), all-zero and full-line strobes;
//   partition IDs below and at or above the configured count, no-prefetch set and clear,
//   ARCACHE[2] clear and set; INCR bursts that cross a 4 KiB page and the top of the address
//   space (served as addressed, the next line modulo 2^40: Errors, requests the IP does not
//   support).
// Latency, handshakes: none (test sequencing).
class gib_port_test_narrow extends gib_port_test;
  function new(gib_port_tb_env e);
    super.new(e);
    name = "narrow";
  endfunction

  virtual task run();
    longint         base;
    gib_port_tb_txn t;
    base = 64'h0000_0077_0000_0000;
    for (int s = 0; s <= bus_size(); s++) begin
      for (int off = 0; off < cfg.bus_bytes; off++) begin
        t = mk_read(8'(off), base + 64 - 2 * cfg.bus_bytes + off, 5, s, 1);
        env.master.issue(t);
        t = mk_write(8'(off), base + 64'h800 + 64 - 2 * cfg.bus_bytes + off, 5, s, 1, off % 3);
        env.master.issue(t);
      end
      base += 128;
    end
    issue_and_wait();
    // AxUSER and AxCACHE fields
    for (int i = 0; i < 32; i++) begin
      t       = mk_read(8'(i), base + i * 64, 0, bus_size(), 1);
      t.user  = {1'(i), 3'(i >> 1), 12'(i * 97)};
      t.cache = 4'(i);
      env.master.issue(t);
      t       = mk_write(8'(i), base + i * 64 + 4096, 3, bus_size(), 1, 1);
      t.user  = {1'(i >> 2), 3'(i), 12'(i * 131)};
      t.cache = 4'(~i);
      env.master.issue(t);
    end
    issue_and_wait();
    // Bursts across a 4 KiB page and across the top of the 40-bit address space
    env.master.issue(mk_read(8'h50, 64'h0000_0077_0001_0FC0, 7, bus_size(), 1));
    env.master.issue(mk_write(8'h51, 64'h0000_0077_0001_0FF1, 3, bus_size(), 1, 0));
    env.master.issue(mk_read(8'h52, 64'h0000_00FF_FFFF_FFE0, 3, bus_size(), 1));
    env.master.issue(mk_write(8'h53, 64'h0000_00FF_FFFF_FFF8, 1, 3, 1, 1));
    // Ends exactly at a page end: served
    env.master.issue(mk_read(8'h54, 64'h0000_0077_0001_0FC0, 64 / cfg.bus_bytes - 1, bus_size(), 1
                     ));
    issue_and_wait();
  endtask
endclass
