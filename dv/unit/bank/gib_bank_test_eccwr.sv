// gib_bank_test_eccwr: a partial write hit on a clean line with an uncorrectable word (Errors,
//   error table, "Uncorrectable, clean line": the request is served from a fresh copy, OKAY).
//
// Function: one request at a time. A clean line is read in; two bits of one word are flipped
//   through the RAM model backdoor; a partial write to the line (its strobes never cover the
//   whole bad word) answers OKAY, the line is re-fetched (one more miss request), and a read
//   then returns the memory data with the written bytes (the reference), OKAY everywhere. The
//   line is written back later with those bytes and no poison. Repeated with the write's bytes
//   inside and outside the bad word.
// Latency, handshakes: sink ready held high.
class gib_bank_test_eccwr extends gib_bank_test_ecc;
  function new(gib_bank_tb_env e);
    super.new(e);
  endfunction

  virtual task run();
    env.mon.allow_err = 1'b1;
    for (int i = 0; i < 4; i++) begin
      logic           [33:0] la;
      int                    way;
      int                    word;
      int unsigned           m0;
      logic           [63:0] s;
      gib_bank_tb_req        w;
      la = fresh_line(rnd_set());
      do_req(mk_read(la));
      find_way(la, way);
      expect_true($sformatf("line 0x%09h found in the tag RAM after its fill", la), way >= 0);
      if (way < 0) return;
      word = cfg.rnd() % 8;
      flip_cw(la, way, bit_at(word, 7) | bit_at(word, 33));
      s = '0;
      if (i % 2 == 0) begin
        for (int b = 0; b < 4; b++) s[word*8+b] = 1'b1;
      end else begin
        s[((word+1)%8)*8+:8] = 8'hff;
      end
      m0 = env.mem.misses_of(la);
      w  = mk_write_strb(la, s, cfg.rnd_line());
      do_req(w);
      expect_eq($sformatf(
                "miss requests of clean line 0x%09h after a partial write met its bad word", la),
                env.mem.misses_of(la) - m0, 1);
      checked_read(la, 1, 0, "a read after the re-fetched partial write");
    end
    finish();
  endtask
endclass
