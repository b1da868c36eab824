// gib_bank_test_part: partition way masks, ways reserved by pending fills, and way enables in
//   victim selection (Ordering and hazards: victim way reserved at MSHR allocation; hazards
//   that send a request to the replay queue; Interfaces, configuration: part_way_mask,
//   way_enable).
//
// Function: partition 1 may allocate into ways 0 and 1 only, partition 0 into the other ways.
//   Lines of partition 0 made resident in a set stay resident (their re-reads make no miss
//   request) while many lines of partition 1 miss in that set; three lines of partition 1 that
//   cycle through its two ways miss again. With fills held, three misses of partition 1 to one
//   set make two miss requests: the third finds both ways of its partition reserved and replays
//   until a fill is written, without taking a way of partition 0 (whose lines stay resident).
//   An all-zero mask falls back to every enabled way: as many lines as ways all stay resident.
//   A cleared way_enable bit stops allocation into that way but its line still hits: after a
//   full set and three times as many new lines, exactly one of the first lines still hits.
// Latency, handshakes: one request at a time, sink ready held high.
class gib_bank_test_part extends gib_bank_test;
  bit set_taken[int unsigned];

  function new(gib_bank_tb_env e);
    super.new(e);
  endfunction

  // A set this test has not used yet (every way of it invalid)
  function int unsigned new_set();
    int unsigned s;
    do s = rnd_set(); while (set_taken.exists(s));
    set_taken[s] = 1'b1;
    return s;
  endfunction

  function gib_bank_tb_req rd(logic [33:0] la, int unsigned part);
    gib_bank_tb_req r;
    r                = mk_read(la);
    r.flit.partition = 3'(part);
    return r;
  endfunction

  task do_rd(logic [33:0] la, int unsigned part);
    gib_bank_tb_req r;
    r = rd(la, part);
    send(r);
    wait_done(r);
  endtask

  // Miss requests made by reading each line of las once more, one at a time
  task reread(logic [33:0] las[$], int unsigned part, output int unsigned n_miss);
    n_miss = 0;
    foreach (las[i]) begin
      int unsigned m0;
      m0 = env.mem.misses_of(las[i]);
      do_rd(las[i], part);
      n_miss += env.mem.misses_of(las[i]) - m0;
    end
  endtask

  virtual task run();
    logic        [15:0] all_ways;
    logic        [15:0] low2;
    logic        [33:0] p0       [$];
    logic        [33:0] p1       [$];
    logic        [33:0] cyc3     [$];
    int unsigned        s;
    int unsigned        n;
    all_ways                  = 16'((32'h1 << cfg.ways) - 1);
    low2                      = 16'h0003;
    env.regs.part_way_mask[1] = low2;
    env.regs.part_way_mask[0] = all_ways & ~low2;
    env.set_regs();
    tick(2);
    // Partition 0 lines stay resident under partition 1 traffic
    s = new_set();
    for (int i = 0; i < int'(cfg.ways) - 2; i++) begin
      p0.push_back(fresh_line(s));
      do_rd(p0[i], 0);
    end
    for (int i = 0; i < 3 * int'(cfg.ways); i++) do_rd(fresh_line(s), 1);
    reread(p0, 0, n);
    expect_eq("miss requests of resident partition 0 lines after partition 1 traffic", n, 0);
    for (int i = 0; i < 3; i++) cyc3.push_back(fresh_line(s));
    foreach (cyc3[i]) do_rd(cyc3[i], 1);
    reread(cyc3, 1, n);
    expect_true($sformatf(
                {
                  "three partition 1 lines on its two ways: %0d miss requests when read ",
                  "again, expected at least one"
                },
                n
                ), n >= 1);
    // Both ways of partition 1 reserved by pending fills: the third miss waits for a fill
    s = new_set();
    p0.delete();
    for (int i = 0; i < int'(cfg.ways) - 2; i++) begin
      p0.push_back(fresh_line(s));
      do_rd(p0[i], 0);
    end
    p1.delete();
    env.mem.hold_fills = 1'b1;
    for (int i = 0; i < 3; i++) begin
      p1.push_back(fresh_line(s));
      send(rd(p1[i], 1));
    end
    tick(80);
    expect_eq("miss requests with both ways of the partition reserved by held fills",
              env.mem.miss_out.size(), 2);
    env.mem.hold_fills = 1'b0;
    drain();
    reread(p0, 0, n);
    expect_eq("miss requests of partition 0 lines after the partition 1 misses that waited", n, 0);
    // All-zero mask: every enabled way
    env.regs.part_way_mask[1] = '0;
    env.set_regs();
    tick(2);
    s = new_set();
    p1.delete();
    for (int i = 0; i < int'(cfg.ways); i++) begin
      p1.push_back(fresh_line(s));
      do_rd(p1[i], 1);
    end
    reread(p1, 1, n);
    expect_eq("miss requests of as many partition 1 lines as ways with an all-zero mask", n, 0);
    // Way 0 disabled for allocation: its line still hits, no new line goes there
    env.regs.part_way_mask = '1;
    env.set_regs();
    tick(2);
    s = new_set();
    p1.delete();
    for (int i = 0; i < int'(cfg.ways); i++) begin
      p1.push_back(fresh_line(s));
      do_rd(p1[i], 0);
    end
    env.regs.way_enable = all_ways & ~16'h0001;
    env.set_regs();
    tick(2);
    for (int i = 0; i < 3 * int'(cfg.ways); i++) do_rd(fresh_line(s), 0);
    reread(p1, 0, n);
    expect_eq("miss requests of the first lines of a set after way 0 was disabled for allocation",
              n, cfg.ways - 1);
    env.regs.way_enable = all_ways;
    env.set_regs();
    tick(2);
    finish();
  endtask
endclass
