// gib_bank_test_wmiss: partial and full-line write misses.
//
// Function: a partial write to a fresh line reads memory once and installs the merged line (a
//   later read hits and returns memory data overlaid with the written bytes). A full-line write
//   to a fresh line installs without a memory read (Merging into an MSHR): no miss request, even
//   for a line whose memory read would fail (the stand-in would answer SLVERR), and later reads
//   hit with the written data. A full-line write merging into a pending read miss, and reads
//   merging behind a full-line write miss, are answered consistently with line order.
// Latency, handshakes: sink ready held high.
class gib_bank_test_wmiss extends gib_bank_test;
  function new(gib_bank_tb_env e);
    super.new(e);
  endfunction

  virtual task run();
    for (int i = 0; i < 4; i++) begin
      logic           [33:0] la;
      gib_bank_tb_req        r;
      // Partial write miss
      la = fresh_line(rnd_set());
      r  = mk_write(la);
      send(r);
      wait_done(r);
      wait_idle();
      expect_eq($sformatf("miss requests for a partial write miss of line 0x%09h", la),
                env.mem.misses_of(la), 1);
      r = mk_read(la);
      send(r);
      wait_done(r);
      expect_eq($sformatf("miss requests for line 0x%09h after a read hit", la), env.mem.misses_of(
                la), 1);
      // Full-line write miss: no memory read; the memory of this line would fail a read
      la                  = fresh_line(rnd_set());
      env.mem.err_map[la] = gib_pkg::RESP_SLVERR;
      r                   = mk_full(la);
      send(r);
      wait_done(r);
      wait_idle();
      expect_eq($sformatf("miss requests for a full-line write miss of line 0x%09h", la),
                env.mem.misses_of(la), 0);
      r = mk_read(la);
      send(r);
      wait_done(r);
      r = mk_write(la);
      send(r);
      wait_done(r);
      r = mk_read(la);
      send(r);
      wait_done(r);
      wait_idle();
      expect_eq($sformatf("miss requests for line 0x%09h after hits", la), env.mem.misses_of(la),
                0);
    end
    // Full-line write merging into a pending read miss, and a read behind a full-line write miss
    for (int i = 0; i < 4; i++) begin
      logic           [33:0] la;
      gib_bank_tb_req        r;
      la                 = fresh_line(rnd_set());
      env.mem.hold_fills = 1'b1;
      send(mk_read(la));
      send(mk_full(la));
      send(mk_read(la));
      tick(40);
      env.mem.hold_fills = 1'b0;
      drain();
      expect_eq($sformatf("miss requests for line 0x%09h (read miss, full write merged)", la),
                env.mem.misses_of(la), 1);
      la = fresh_line(rnd_set());
      send(mk_full(la));
      send(mk_read(la));
      send(mk_write(la));
      send(mk_read(la));
      drain();
      expect_eq($sformatf("miss requests for line 0x%09h (full write miss first)", la),
                env.mem.misses_of(la), 0);
    end
    finish();
  endtask
endclass
