// gib_port_test_incr256_all: 256-beat INCR bursts at every size, aligned and unaligned, inside a
//   page and across a 4 KiB page.
//
// Function: for every AxSIZE up to the bus width, a 256-beat read and write from an aligned line
//   start, from an address unaligned to the size, and from a start that makes the burst cross a
//   4 KiB page (served as addressed: Errors, requests the IP does not support). A full-width
//   256-beat burst touches more lines than the port has read or write slots, so it streams as
//   slots free. Same-ID bursts back to back and different IDs in parallel; write strobes random
//   on every lane; random R and B backpressure, line-request ready and return order.
// Latency, handshakes: none (test sequencing).
class gib_port_test_incr256_all extends gib_port_test;
  function new(gib_port_tb_env e);
    super.new(e);
    name = "incr256_all";
  endfunction

  virtual task run();
    longint      page;
    longint      a;
    int unsigned total;
    page                  = 64'h0000_0043_0000_0000;
    env.bank.rd_delay_max = 40;
    for (int s = 0; s <= bus_size(); s++) begin
      total = 256 << s;
      for (int v = 0; v < 3; v++) begin
        case (v)
          0:       a = page;  // aligned to the line
          1:       a = page + 64'h100 + 64'h3;  // unaligned to the size (first beat partial)
          default: a = page + 64'h1000 - total / 2 + 64'h5;  // crosses the page in its middle
        endcase
        // same ID for the two reads of a size, another ID for the writes
        env.master.issue(mk_read(8'h60 + 8'(s), a, 255, s, 1));
        env.master.issue(mk_write(8'h70 + 8'(s), a + 64'h20_0000, 255, s, 1, (v == 0) ? 1 : 0));
        page += 64'h4000;
      end
      issue_and_wait();
    end
    // two IDs in parallel at full width, across pages, and a read behind a write of the same lines
    env.master.issue(mk_read(8'h01, page + 64'hFC0, 255, bus_size(), 1));
    env.master.issue(mk_read(8'h02, page + 64'h1FC8, 255, bus_size(), 1));
    env.master.issue(mk_write(8'h03, page + 64'h3F00, 255, bus_size(), 1, 1));
    issue_and_wait();
    env.master.issue(mk_read(8'h03, page + 64'h3F00, 255, bus_size(), 1));
    issue_and_wait();
  endtask
endclass
