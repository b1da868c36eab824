// gib_bank_test_noalloc: reads with read_alloc clear.
//
// Function: a no-allocate read miss returns the memory data without installing the line, so the
//   next access misses again (one more miss request each time); after an allocating read the
//   line hits, and a no-allocate read of a present line hits with the hit latency. A write to a
//   line with a pending no-allocate miss may not merge (the MSHR does not install): the read
//   returns the data from before the write, exactly.
// Latency, handshakes: sink ready held high.
class gib_bank_test_noalloc extends gib_bank_test;
  function new(gib_bank_tb_env e);
    super.new(e);
  endfunction

  virtual task run();
    for (int i = 0; i < 4; i++) begin
      logic           [33:0] la;
      gib_bank_tb_req        r;
      la = fresh_line(rnd_set());
      r  = mk_read(la, 1'b0);
      send(r);
      wait_done(r);
      wait_idle();
      expect_eq($sformatf("miss requests after a no-allocate read of line 0x%09h", la),
                env.mem.misses_of(la), 1);
      r = mk_read(la, 1'b0);
      send(r);
      wait_done(r);
      wait_idle();
      expect_eq($sformatf("miss requests after a second no-allocate read of line 0x%09h", la),
                env.mem.misses_of(la), 2);
      r = mk_read(la, 1'b1);
      send(r);
      wait_done(r);
      wait_idle();
      expect_eq($sformatf("miss requests after an allocating read of line 0x%09h", la),
                env.mem.misses_of(la), 3);
      r = mk_write(la);
      send(r);
      wait_done(r);
      wait_idle();
      r = mk_read(la, 1'b0);
      send(r);
      wait_done(r);
      wait_idle();
      expect_eq($sformatf("miss requests after a no-allocate read hit of line 0x%09h", la),
                env.mem.misses_of(la), 3);
      expect_eq("no-allocate read hit: half 0 cycle after req_i.valid", r.t_rd[0] - r.t_send, 6);
      // A write behind a pending no-allocate miss
      la                 = fresh_line(rnd_set());
      env.mem.hold_fills = 1'b1;
      r                  = mk_read(la, 1'b0);
      r.strict           = 1'b1;
      send(r);
      send(mk_write(la));
      send(mk_read(la));
      tick(40);
      env.mem.hold_fills = 1'b0;
      drain();
    end
    finish();
  endtask
endclass
