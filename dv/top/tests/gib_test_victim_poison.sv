// gib_test_victim_poison: an uncorrectable word in a dirty victim (test plan, Races: "An
// uncorrectable error on a dirty victim"), without the register block's log and interrupt.
//
// Function: per bank, line X of a fresh set is written whole (dirty, no memory read); two
//   check bits of word W of that set's codeword are flipped in every way through the data RAM
//   test backdoor (the data bits stay intact, the word decodes uncorrectable); full-line writes
//   of other lines into the set follow until X is evicted. Checks (Errors, error table and
//   "Poison encoding"): the writeback of X carries WUSER poison on word W only and the data
//   written to X; a later read of X misses, memory answers SLVERR on the beat holding the
//   poisoned word, and the read gets SLVERR on every beat (memory read error: every merged
//   target gets the fill's code). Ends with a read-back of every touched line.
// Latency, handshakes: the backdoor acts at a falling clk edge with the bank idle.
class gib_test_victim_poison extends gib_test_base;
  localparam int unsigned SET = 50;
  localparam int unsigned WORD = 3;

  function new(gib_tb_env env_i);
    super.new(env_i, "victim_poison");
  endfunction

  // XOR mask flipping check bits 2 and 5 of word w (syndrome of even weight: uncorrectable)
  function logic [gib_pkg::ECC_LINE_BITS-1:0] check_flip(int unsigned w);
    logic [gib_pkg::ECC_LINE_BITS-1:0] x;
    x                                                = '0;
    x[w*gib_pkg::ECC_WORD_BITS+gib_pkg::WORD_BITS+2] = 1'b1;
    x[w*gib_pkg::ECC_WORD_BITS+gib_pkg::WORD_BITS+5] = 1'b1;
    return x;
  endfunction

  task flip(int unsigned bank, int unsigned set, logic [gib_pkg::ECC_LINE_BITS-1:0] x);
    @(posedge env.ctrl.clk);
    env.ctrl.bd_bank <= bank;
    env.ctrl.bd_set  <= set;
    env.ctrl.bd_xor  <= x;
    env.ctrl.bd_flip <= 1'b1;
    @(posedge env.ctrl.clk);
    env.ctrl.bd_flip <= 1'b0;
    @(posedge env.ctrl.clk);
  endtask

  virtual task run();
    longint                        x;
    longint                        wa;
    int unsigned                   n;
    int                            e;
    gib_dv_agents_pkg::gib_axi_txn t;
    env.set_full_speed();
    env.mem.set_latency(30, 30, 20, 20);
    env.sb.expect_no_poison = 1'b0;
    for (int unsigned b = 0; b < env.cfg.num_banks; b++) begin
      x = env.line_addr(b, SET, 500);
      one(0, env.seq.line(1'b1, x, 8'h01), "full-line write of the victim line");
      env.cycles(20);
      flip(b, SET, check_flip(WORD));
      // evict X by full-line writes of other lines of its set
      for (n = 0; n < 4 * env.cfg.num_ways && mem_writes(x) == 0; n++) begin
        one(n % env.np, env.seq.line(1'b1, env.line_addr(b, SET, 600 + n), 8'h02),
            "evicting write");
        for (int unsigned c = 0; c < 200 && mem_writes(x) == 0; c++) env.cycles(1);
      end
      check(mem_writes(x) == 1, $sformatf(
            "bank %0d: line %010h not written back once after %0d evicting writes (%0d)",
            b,
            x,
            n,
            mem_writes(
                x
            )
            ));
      env.cycles(200);  // the writeback's W beats follow its AW
      // the writeback: poison on word WORD only, data as written
      for (int unsigned w = 0; w < 8; w++) begin
        wa = (x >> 3) + w;
        check((env.mem.poison.exists(wa) && env.mem.poison[wa]) == (w == WORD), $sformatf(
              "bank %0d: writeback of %010h word %0d: WUSER poison %0b, expected %0b",
              b,
              x,
              w,
              env.mem.poison.exists(
                  wa
              ) && env.mem.poison[wa],
              w == WORD
              ));
      end
      for (int unsigned i = 0; i < 64; i++) begin
        e = env.model.expected_byte(x + i);
        if (e >= 0 && int'(env.mem.peek(x + i)) != e) begin
          gib_dv_log::error(name, $sformatf(
                            "bank %0d: writeback of %010h byte %0d: memory %02h, written %02h",
                            b,
                            x,
                            i,
                            env.mem.peek(
                                x + i
                            ),
                            e
                            ));
          break;
        end
      end
      // a read of X now fetches the poisoned word from memory
      t = env.seq.line(1'b0, x, 8'h03);
      one(1 % env.np, t, "read of the poisoned line");
      foreach (t.rresp[i])
      check(t.rresp[i] == 2'b10, $sformatf(
            "bank %0d: read of %010h beat %0d: RRESP %0d, expected SLVERR from memory's poison",
            b,
            x,
            i,
            t.rresp[i]
            ));
    end
    check(env.mem.poison_reads > 0, "memory answered no read of a poisoned word");
    env.readback(name);
  endtask
endclass
