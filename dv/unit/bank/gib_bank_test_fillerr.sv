// gib_bank_test_fillerr: a fill error fanned out to every merged target.
//
// Function: with fills held, a read miss and CFG.mshr_secondaries more reads and writes to a line
//   whose memory read fails make exactly one miss request; when the fill comes back with SLVERR
//   (then DECERR), every read gets the fill's code in all four responses and every write SLVERR
//   (Errors, memory read error), and nothing is installed: the next read misses again and fails
//   again. The line is never written back.
// Latency, handshakes: sink ready held high.
class gib_bank_test_fillerr extends gib_bank_test;
  function new(gib_bank_tb_env e);
    super.new(e);
  endfunction

  virtual task run();
    for (int i = 0; i < 4; i++) begin
      logic               [33:0] la;
      gib_bank_tb_req            r;
      gib_pkg::axi_resp_e        code;
      code               = (i % 2) ? gib_pkg::RESP_DECERR : gib_pkg::RESP_SLVERR;
      la                 = make_err_line(rnd_set(), code);
      env.mem.hold_fills = 1'b1;
      r                  = mk_read(la);
      send(r);
      for (int k = 0; k < int'(cfg.secondaries); k++) begin
        if ((k + i) % 2 == 0) send(mk_write(la));
        else send(mk_read(la));
      end
      tick(60);
      expect_eq($sformatf("miss requests for line 0x%09h with merged targets", la),
                env.mem.misses_of(la), 1);
      env.mem.hold_fills = 1'b0;
      drain();
      r = mk_read(la);
      send(r);
      wait_done(r);
      wait_idle();
      expect_eq($sformatf("miss requests for line 0x%09h after a failed fill and a read", la),
                env.mem.misses_of(la), 2);
    end
    finish();
  endtask
endclass
