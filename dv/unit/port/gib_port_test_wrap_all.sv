// gib_port_test_wrap_all: WRAP bursts of every legal length and size from every start beat, with
//   the wrap container at the start, in the middle and at the end of a line.
//
// Function: for every AxSIZE up to the bus width and every length 2, 4, 8 and 16, a read and a
//   write from each beat of the container; containers smaller than a line are placed at line
//   offset 0, in the middle and against the line end (one flit covering the container), those of
//   a line or more wrap across lines (one flit per run of beats in a line, the start line again
//   after the wrap when the start is inside a line). Write strobes are random on every lane,
//   inactive ones included; R and B backpressure and return order are random.
// Latency, handshakes: none (test sequencing).
class gib_port_test_wrap_all extends gib_port_test;
  function new(gib_port_tb_env e);
    super.new(e);
    name = "wrap_all";
  endfunction

  virtual task run();
    longint            base;
    longint            cont;
    int unsigned       lens [4] = '{1, 3, 7, 15};
    int unsigned       span;
    int unsigned       nb;
    int unsigned       npos;
    logic        [7:0] id;
    base = 64'h0000_0032_0000_0000;
    id   = 8'h00;
    for (int s = 0; s <= bus_size(); s++) begin
      foreach (lens[li]) begin
        nb   = 1 << s;
        span = nb * (lens[li] + 1);
        npos = (span < 64) ? 3 : 1;
        for (int p = 0; p < npos; p++) begin
          // container offset in the line: 0, the middle (aligned to span), the line end
          cont = base + ((p == 0) ? 0 : (p == 1) ? ((32 / span) * span) : (64 - span));
          for (int st = 0; st <= lens[li]; st++) begin
            env.master.issue(mk_read(id, cont + st * nb, lens[li], s, 2));
            env.master.issue(
                mk_write(
                id + 8'h40, cont + 64'h10_0000 + st * nb, lens[li], s, 2, (st % 4 == 3) ? 1 : 0));
            id = (id + 8'h01) % 8'h20;
          end
          base += 512;
        end
      end
      issue_and_wait();
    end
  endtask
endclass
