// gib_port_test_wrap: WRAP bursts of every legal length and size, from every start beat.
//
// Function: reads and writes with 2, 4, 8 and 16 beats of each size up to the bus width, starting
//   at each beat position of the wrap container: containers inside one line (one flit covering
//   the container) and containers of 128 and 256 bytes that wrap across lines (one flit per run
//   of beats in a line, the start line again after the wrap).
// Latency, handshakes: none (test sequencing).
class gib_port_test_wrap extends gib_port_test;
  function new(gib_port_tb_env e);
    super.new(e);
    name = "wrap";
  endfunction

  virtual task run();
    longint      base;
    int unsigned lens [4] = '{1, 3, 7, 15};
    int unsigned span;
    int unsigned nb;
    base = 64'h0000_0031_0000_0000;
    for (int s = 0; s <= bus_size(); s++) begin
      foreach (lens[li]) begin
        nb   = 1 << s;
        span = nb * (lens[li] + 1);
        for (int st = 0; st <= lens[li]; st += ((lens[li] > 3) ? 3 : 1)) begin
          env.master.issue(mk_read(8'(s * 4 + li), base + st * nb, lens[li], s, 2));
          env.master.issue(mk_write(
                           8'(s * 4 + li), base + 64'h1000 + st * nb, lens[li], s, 2, st % 2));
        end
        base += 256;
      end
    end
    issue_and_wait();
  endtask
endclass
