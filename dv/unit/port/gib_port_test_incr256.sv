// gib_port_test_incr256: 256-beat INCR bursts, read and write.
//
// Function: full-width 256-beat reads and writes from the start of a page (64 lines on a
//   128-bit port, 32 on a 64-bit port: more lines than the port has read slots, so the burst
//   streams as slots free), narrow 256-beat bursts from unaligned addresses, the same ID back to
//   back and two IDs in parallel, with random return order and R/B backpressure.
// Latency, handshakes: none (test sequencing).
class gib_port_test_incr256 extends gib_port_test;
  function new(gib_port_tb_env e);
    super.new(e);
    name = "incr256";
  endfunction

  virtual task run();
    longint page;
    page                  = 64'h0000_0042_0000_0000;
    env.bank.rd_delay_max = 40;
    // full-width, page aligned, same ID back to back
    for (int i = 0; i < 2; i++) begin
      env.master.issue(mk_read(8'h11, page + i * 4096, 255, bus_size(), 1));
      env.master.issue(mk_write(8'h11, page + 64'h10_0000 + i * 4096, 255, bus_size(), 1, i));
    end
    // two IDs in parallel
    env.master.issue(mk_read(8'h21, page + 3 * 4096, 255, bus_size(), 1));
    env.master.issue(mk_read(8'h22, page + 4 * 4096, 255, bus_size(), 1));
    env.master.issue(mk_write(8'h23, page + 64'h10_0000 + 3 * 4096, 255, bus_size(), 1, 0));
    env.master.issue(mk_write(8'h24, page + 64'h10_0000 + 4 * 4096, 255, bus_size(), 1, 1));
    issue_and_wait();
    // narrow 256-beat bursts from unaligned addresses inside one page
    for (int s = 0; s < bus_size(); s++) begin
      env.master.issue(mk_read(8'h30 + s, page + 5 * 4096 + 3 + s * 64, 255, s, 1));
      env.master.issue(mk_write(8'h30 + s, page + 6 * 4096 + 5 + s * 64, 255, s, 1, 0));
    end
    issue_and_wait();
    // full-line writes with no backpressure
    env.master.rready_pct = 100;
    env.master.bready_pct = 100;
    env.bank.ready_pct    = 100;
    env.master.issue(mk_write(8'h41, page + 7 * 4096, 255, bus_size(), 1, 1));
    env.master.issue(mk_read(8'h41, page + 7 * 4096, 255, bus_size(), 1));
    issue_and_wait();
  endtask
endclass
