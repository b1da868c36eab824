// gib_test_smoke: directed end-to-end smoke test of the cache.
//
// Function: on lines of chosen banks and sets (the specification's hash): read miss then hit,
//   write hit (full and partial), partial and full-line write miss, dirty eviction of a set
//   filled past its ways and re-miss of the evicted lines, secondary merges of reads from four
//   ports to one missing line, no-allocate reads (ARCACHE allocate bits clear), and INCR /
//   WRAP / FIXED, narrow and unaligned bursts. Memory traffic per line is checked at the
//   memory slave (what memory sees, not latency); data through the reference model; then a
//   read-back of every touched line, and one APB read that must complete.
// Latency, handshakes: each step waits for its bursts to complete.
class gib_test_smoke extends gib_test_base;
  function new(gib_tb_env env_i);
    super.new(env_i, "smoke");
  endfunction

  virtual task run();
    longint                               l0;
    longint                               l1;
    longint                               l2;
    longint                               l3;
    longint                               l4;
    longint                               ev      [$];
    int unsigned                          r0;
    int unsigned                          nw;
    int unsigned                          np;
    int unsigned                          pb;
    gib_dv_agents_pkg::gib_axi_txn        t;
    logic                          [31:0] prdata;
    bit                                   pslverr;
    np = env.np;
    pb = env.port_bytes;
    env.set_full_speed();
    foreach (env.masters[p]) begin
      env.masters[p].rready_pct = 70;
      env.masters[p].bready_pct = 70;
    end
    env.mem.set_latency(40, 40, 20, 20);

    // 1. read miss, then hit from another port
    l0 = env.line_addr(0, 5, 1);
    one(0, env.seq.line(1'b0, l0, 8'h01), "read miss");
    check(mem_reads(l0) == 1, $sformatf(
          "read miss of %010h: %0d memory reads, expected 1", l0, mem_reads(l0)));
    one(1 % np, env.seq.line(1'b0, l0, 8'h02), "read hit");
    check(mem_reads(l0) == 1, $sformatf(
          "read hit of %010h: %0d memory reads, expected 1", l0, mem_reads(l0)));

    // 2. write hits: full line, then a narrow partial write; no memory traffic
    one(2 % np, env.seq.line(1'b1, l0, 8'h03), "full-line write hit");
    t = env.seq.make(1'b1, l0 + 6, 0, 1, gib_dv_agents_pkg::gib_axi_txn::INCR, 8'h04);
    one(3 % np, t, "narrow write hit");
    one(0, env.seq.line(1'b0, l0, 8'h05), "read after write hit");
    check(mem_reads(l0) == 1 && mem_writes(l0) == 0, $sformatf(
          "write hits of %010h: %0d memory reads, %0d writes, expected 1 and 0",
          l0,
          mem_reads(
              l0
          ),
          mem_writes(
              l0
          )
          ));

    // 3. partial write miss: one memory read (merge over the fill)
    l1 = env.line_addr(1, 9, 2);
    t  = env.seq.make(1'b1, l1 + 8, 1, 2, gib_dv_agents_pkg::gib_axi_txn::INCR, 8'h06);
    one(1 % np, t, "partial write miss");
    one(2 % np, env.seq.line(1'b0, l1, 8'h07), "read after partial write miss");
    check(mem_reads(l1) == 1, $sformatf(
          "partial write miss of %010h: %0d memory reads", l1, mem_reads(l1)));

    // 4. full-line write miss: installed without a memory read, then hits
    l2 = env.line_addr(env.cfg.num_banks - 1, 11, 3);
    one(3 % np, env.seq.line(1'b1, l2, 8'h08), "full-line write miss");
    one(0, env.seq.line(1'b0, l2, 8'h09), "read after full-line write miss");
    check(mem_reads(l2) == 0, $sformatf(
          "full-line write miss of %010h: %0d memory reads", l2, mem_reads(l2)));

    // 5. dirty eviction: ways + 1 full-line writes to one set, then re-read them all
    nw = env.cfg.num_ways;
    ev.delete();
    for (int unsigned i = 0; i <= nw; i++) ev.push_back(env.line_addr(1, 7, 100 + i));
    foreach (ev[i]) one(i % np, env.seq.line(1'b1, ev[i], 8'(i)), "eviction fill write");
    begin
      int unsigned wb;
      int unsigned n;
      n  = 0;
      wb = 0;
      while (wb == 0 && n < 5000) begin
        env.cycles(1);
        n++;
        wb = 0;
        foreach (ev[i]) wb += mem_writes(ev[i]);
      end
      check(wb >= 1, $sformatf(
            "%0d dirty lines written to one set of %0d ways: no writeback", nw + 1, nw));
      env.cycles(200);
      // written-back data must be the data written (one writer, no concurrency)
      foreach (ev[i]) begin
        if (mem_writes(ev[i]) == 0) continue;
        for (int unsigned b = 0; b < 64; b++) begin
          if (int'(env.mem.peek(ev[i] + b)) != env.model.expected_byte(ev[i] + b)) begin
            gib_dv_log::error(name, $sformatf(
                              "writeback of %010h byte %0d: memory %02h, wrote %02h",
                              ev[i],
                              b,
                              env.mem.peek(
                                  ev[i] + b
                              ),
                              env.model.expected_byte(
                                  ev[i] + b
                              )
                              ));
            break;
          end
        end
      end
      // lines evicted before the re-reads must each miss when re-read (a re-read may evict
      // another line, so only the lines written back before the re-reads are checked)
      begin
        int unsigned rd_before  [$];
        bit          was_evicted[$];
        foreach (ev[i]) begin
          rd_before.push_back(mem_reads(ev[i]));
          was_evicted.push_back(mem_writes(ev[i]) != 0);
        end
        foreach (ev[i]) one(i % np, env.seq.line(1'b0, ev[i], 8'(i)), "re-read after eviction");
        foreach (ev[i]) begin
          if (was_evicted[i])
            check(mem_reads(ev[i]) > rd_before[i], $sformatf(
                  "evicted line %010h read back without a memory read", ev[i]));
        end
      end
    end

    // 6. secondary merges: reads of one missing line from four ports at once
    l3 = env.line_addr(2 % env.cfg.num_banks, 13, 4);
    for (int unsigned i = 0; i < 4; i++) begin
      if (i == 0) t = env.seq.line(1'b0, l3, 8'h10);
      else
        t = env.seq.make(
            1'b0,
            l3 + 16 * i - ((i == 3) ? 5 : 0),
            0,
            (i == 3) ? 0 : 2,
            gib_dv_agents_pkg::gib_axi_txn::INCR,
            8'(8'h10 + i)
        );
      env.masters[i%np].issue(t);
    end
    env.wait_idle(50000, "secondary merges");
    check(mem_reads(l3) == 1, $sformatf(
          "4 reads of missing line %010h: %0d memory reads, %s",
          l3,
          mem_reads(
              l3
          ),
          "expected 1 (merged)"
          ));

    // 7. no-allocate reads are not installed; an allocating read is
    l4      = env.line_addr(0, 17, 5);
    t       = env.seq.line(1'b0, l4, 8'h20);
    t.cache = 4'b0011;
    one(0, t, "no-allocate read 1");
    t       = env.seq.line(1'b0, l4, 8'h21);
    t.cache = 4'b0011;
    one(1 % np, t, "no-allocate read 2");
    check(mem_reads(l4) == 2, $sformatf(
          "two no-allocate reads of %010h: %0d memory reads", l4, mem_reads(l4)));
    one(0, env.seq.line(1'b0, l4, 8'h22), "allocating read");
    one(1 % np, env.seq.line(1'b0, l4, 8'h23), "read after allocation");
    check(mem_reads(l4) == 3, $sformatf(
          "no-allocate x2, allocate, hit on %010h: %0d memory reads, expected 3", l4, mem_reads(l4)
          ));

    // 8. burst types, narrow and unaligned, across line boundaries
    begin
      longint b;
      b = 40'h00_0004_0000;
      one(0, env.seq.make(1'b1, b + 8, 7, $clog2(pb), gib_dv_agents_pkg::gib_axi_txn::INCR, 8'h30),
          "INCR write across lines");
      one(1 % np, env.seq.make(1'b0, b + 3, 9, 1, gib_dv_agents_pkg::gib_axi_txn::INCR, 8'h31),
          "narrow unaligned INCR read");
      one(2 % np, env.seq.make(
          1'b1, b + 96 + pb, 3, $clog2(pb), gib_dv_agents_pkg::gib_axi_txn::WRAP, 8'h32),
          "WRAP write");
      one(3 % np, env.seq.make(
          1'b0, b + 96 + 2 * pb, 3, $clog2(pb), gib_dv_agents_pkg::gib_axi_txn::WRAP, 8'h33),
          "WRAP read");
      // WRAP bursts over two lines (128-byte container), starting in the second line
      one(0, env.seq.make(
          1'b1,
          b + 1024 + 64 + 2 * pb,
          128 / pb - 1,
          $clog2(
              pb
          ),
          gib_dv_agents_pkg::gib_axi_txn::WRAP,
          8'h3a
          ), "two-line WRAP write");
      one(1 % np, env.seq.make(
          1'b0,
          b + 1024 + 64 + 3 * pb,
          128 / pb - 1,
          $clog2(
              pb
          ),
          gib_dv_agents_pkg::gib_axi_txn::WRAP,
          8'h3b
          ), "two-line WRAP read");
      one(0, env.seq.make(1'b1, b + 200, 3, 2, gib_dv_agents_pkg::gib_axi_txn::FIXED, 8'h34),
          "FIXED write");
      one(1 % np, env.seq.make(1'b0, b + 201, 3, 1, gib_dv_agents_pkg::gib_axi_txn::FIXED, 8'h35),
          "FIXED read");
      one(2 % np, env.seq.make(
          1'b0, b + 4096 - 32, 15, 0, gib_dv_agents_pkg::gib_axi_txn::INCR, 8'h36),
          "byte INCR read to a page end");
      one(3 % np, env.seq.make(
          1'b1, b + 4096, 255, $clog2(pb), gib_dv_agents_pkg::gib_axi_txn::INCR, 8'h37),
          "256-beat write");
      one(0, env.seq.make(
          1'b0, b + 4096, 255, $clog2(pb), gib_dv_agents_pkg::gib_axi_txn::INCR, 8'h38),
          "256-beat read");
    end

    env.readback("smoke");
    env.apb.read(12'h000, prdata, pslverr);
    gib_dv_log::info(name, $sformatf("APB read of 0x000: %08h, PSLVERR %0b", prdata, pslverr));
  endtask
endclass
