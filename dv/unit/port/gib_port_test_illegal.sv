// gib_port_test_illegal: illegal atomics, unsupported requests and error responses.
//
// Function: illegal atomics (AWLOCK set, reserved AWATOP, two-beat store, misaligned load, swap
//   of 16 bytes, compare not aligned to half its size, compare with the wrong burst type): SLVERR
//   on B and on the R beats of those with read data, zero data, no flit. Unsupported requests on
//   both channels (WRAP of 3 beats, unaligned WRAP, AxBURST 3, AxSIZE wider than the bus): SLVERR,
//   AxLEN+1 zero beats on R, every W beat taken, no flit. WLAST early and missing (the port frames
//   W by AWLEN). SLVERR and DECERR injected on chosen 128-bit granules of reads (RRESP per beat)
//   and SLVERR or DECERR on chosen lines of multi-line writes (worst response on B: DECERR over
//   SLVERR over OKAY). Local completions keep their place in the per-ID order.
// Latency, handshakes: none (test sequencing).
class gib_port_test_illegal extends gib_port_test;
  function new(gib_port_tb_env e);
    super.new(e);
    name = "illegal";
  endfunction

  virtual task run();
    longint         base;
    gib_port_tb_txn t;
    base   = 64'h0000_00AA_0000_0000;
    // Illegal atomics
    t      = mk_atomic(8'h01, base, 2, 0, 0, 4, 8);
    t.lock = 1'b1;
    env.master.issue(t);  // AWLOCK set on an AtomicLoad
    t      = mk_atomic(8'h02, base, 3, 0, 0, 4, 8);
    t.atop = 6'b110010;
    env.master.issue(t);  // reserved AWATOP
    t      = mk_atomic(8'h03, base, 3, 0, 0, 4, 8);
    t.atop = 6'b111000;
    env.master.issue(t);  // reserved AWATOP
    env.master.issue(mk_atomic(8'h04, base, 2, 1, 3, 4, 6));  // misaligned AtomicLoad
    t      = mk_write(8'h05, base + 16, 1, 2, 1, 1);
    t.atop = 6'b010000;
    env.master.issue(t);  // AtomicStore in two beats
    if (cfg.bus_bytes == 16) begin
      t      = mk_write(8'h06, base + 16, 0, 4, 1, 1);
      t.atop = 6'b110000;
      env.master.issue(t);  // AtomicSwap of 16 bytes
    end
    env.master.issue(mk_atomic(8'h07, base, 4, 0, 0, 8, 2));  // compare not aligned to half
    t      = mk_write(8'h08, base + 8, 0, 3, 2, 1);
    t.atop = 6'b110001;
    env.master.issue(t);  // compare with WRAP in one beat (unsupported WRAP length too)
    t      = mk_write(8'h09, base + 16, 64 / cfg.bus_bytes / 2 - 1, bus_size(), 1, 1);
    t.atop = 6'b110001;
    env.master.issue(t);  // 32-byte compare at offset 16 as INCR: must be WRAP
    // a legal read of the same ID after the illegal atomic: order is kept
    env.master.issue(mk_read(8'h04, base + 64'h400, 3, bus_size(), 1));
    issue_and_wait();
    // Unsupported requests, each on R and on W
    for (int w = 0; w < 2; w++) begin
      for (int c = 0; c < 4; c++) begin
        longint      a;
        int unsigned len;
        int unsigned sz;
        int unsigned bu;
        a   = base + 64'h1000 + c * 256;
        len = 3;
        sz  = bus_size();
        bu  = 2;
        case (c)
          0: len = 2;  // WRAP of 3 beats
          1: a = a + 1;  // unaligned WRAP
          2: bu = 3;  // reserved burst type
          default: begin
            sz = bus_size() + 1;  // wider than the bus
            bu = 1;
          end
        endcase
        if (w == 1) env.master.issue(mk_write(8'h20 + c, a, len, sz, bu, 0));
        else env.master.issue(mk_read(8'h20 + c, a, len, sz, bu));
        // a legal same-ID transaction behind it
        if (w == 1) env.master.issue(mk_write(8'h20 + c, base + 64'h2000 + c * 64, 0, 2, 1, 1));
        else env.master.issue(mk_read(8'h20 + c, base + 64'h2000 + c * 64, 0, 2, 1));
      end
    end
    issue_and_wait();
    // WLAST on the wrong beat
    t            = mk_write(8'h30, base + 64'h3000, 7, bus_size(), 1, 1);
    t.wlast_beat = 3;
    env.master.issue(t);
    t            = mk_write(8'h30, base + 64'h3100, 3, bus_size(), 1, 1);
    t.wlast_beat = 99;
    env.master.issue(t);
    env.master.issue(mk_write(8'h31, base + 64'h3200, 1, bus_size(), 1, 1));
    issue_and_wait();
    // Error responses injected by address
    for (int g = 0; g < 16; g += 3) begin
      env.bank.rd_err[(base + 64'h4000 + g * 16) >> 4] = (g % 2) ? gib_pkg::RESP_DECERR :
          gib_pkg::RESP_SLVERR;
    end
    env.bank.wr_err[(base+64'h5040)>>6] = gib_pkg::RESP_SLVERR;
    env.bank.wr_err[(base+64'h5080)>>6] = gib_pkg::RESP_DECERR;
    env.bank.wr_err[(base+64'h5140)>>6] = gib_pkg::RESP_SLVERR;
    env.master.issue(mk_read(8'h40, base + 64'h4000, 256 / cfg.bus_bytes - 1, bus_size(), 1));
    env.master.issue(mk_read(8'h41, base + 64'h4004, 63, 0, 1));
    env.master.issue(mk_read(8'h42, base + 64'h4010, 3, bus_size(), 2));
    env.master.issue(mk_write(8'h43, base + 64'h5000, 256 / cfg.bus_bytes - 1, bus_size(), 1, 1));
    env.master.issue(mk_write(8'h43, base + 64'h5100, 0, 0, 1, 1));
    env.master.issue(mk_write(8'h44, base + 64'h5140, 128 / cfg.bus_bytes - 1, bus_size(), 1, 1));
    issue_and_wait();
  endtask
endclass
