// gib_port_test_err_beat: error responses per beat on R and per line on B.
//
// Function: every 128-bit granule of a 4 KiB region gets a response of its own (OKAY, SLVERR or
//   DECERR) in the bank stand-in's returns, and a quarter of its lines SLVERR and an eighth DECERR
//   on their write done.
//   Random reads of every burst type, size, length and alignment over the region must carry on
//   each beat the response of the granule holding its bytes (on a 64-bit port two beats share a
//   granule: Interfaces, decision on error granularity); writes spanning lines must return the
//   worst response of their lines on B (Ordering: a burst spanning lines is merged in order).
//   Exclusive reads of granules with errors (SLVERR or DECERR, the others OKAY), and locally
//   completed unsupported requests of the same IDs (zero data, SLVERR) keep their per-ID order
//   among them. Random R and B backpressure and return order.
// Latency, handshakes: none (test sequencing).
class gib_port_test_err_beat extends gib_port_test;
  int unsigned n_txn;

  function new(gib_port_tb_env e);
    super.new(e);
    name  = "err_beat";
    n_txn = 300;
    void'($value$plusargs("n=%d", n_txn));
  endfunction

  function gib_port_tb_txn region_burst(longint region, bit is_write);
    int unsigned    r;
    int unsigned    burst;
    int unsigned    size;
    int unsigned    len;
    longint         a;
    gib_port_tb_txn t;
    r     = gib_port_tb_cfg::rnd() % 100;
    burst = (r < 60) ? 1 : (r < 80) ? 2 : 0;
    size  = gib_port_tb_cfg::rnd() % (bus_size() + 1);
    r     = gib_port_tb_cfg::rnd() % 4;
    if (burst == 2) len = (r == 0) ? 1 : (r == 1) ? 3 : (r == 2) ? 7 : 15;
    else if (burst == 0) len = gib_port_tb_cfg::rnd() % 8;
    else len = gib_port_tb_cfg::rnd() % 48;
    a = region + (gib_port_tb_cfg::rnd() % 4096);
    if (burst == 2 || gib_port_tb_cfg::rnd() % 2 == 0) a = a & ~((longint'(1) << size) - 1);
    if (is_write) t = mk_write(rand_id(), a, len, size, burst, gib_port_tb_cfg::rnd() % 2);
    else t = mk_read(rand_id(), a, len, size, burst);
    return t;
  endfunction

  virtual task run();
    longint         region;
    gib_port_tb_txn t;
    int unsigned    r;
    int unsigned    outb;
    region = 64'h0000_00CC_0000_0000;
    for (int g = 0; g < 256; g++) begin
      r = gib_port_tb_cfg::rnd() % 4;
      if (r == 2) env.bank.rd_err[(region>>4)+g] = gib_pkg::RESP_SLVERR;
      else if (r == 3) env.bank.rd_err[(region>>4)+g] = gib_pkg::RESP_DECERR;
    end
    for (int l = 0; l < 64; l++) begin
      r = gib_port_tb_cfg::rnd() % 8;
      if (r < 2) env.bank.wr_err[(region>>6)+l] = gib_pkg::RESP_SLVERR;
      else if (r == 2) env.bank.wr_err[(region>>6)+l] = gib_pkg::RESP_DECERR;
    end
    for (int unsigned i = 0; i < n_txn; i++) begin
      r = gib_port_tb_cfg::rnd() % 100;
      if (r < 8) begin
        // legal exclusive read of 2 to 64 bytes
        outb = 2 << (gib_port_tb_cfg::rnd() % 6);
        if (outb > cfg.bus_bytes * 16) outb = cfg.bus_bytes * 16;
        t = mk_read(
            rand_id(),
            region + (gib_port_tb_cfg::rnd() % 64) * 64 +
                    (gib_port_tb_cfg::rnd() % (64 / outb)) * outb,
            (outb > cfg.bus_bytes) ? outb / cfg.bus_bytes - 1 : 0,
            (outb > cfg.bus_bytes) ? bus_size() : gib_port_tb_model::log2i(
                outb
            ),
            1
        );
        t.lock = 1'b1;
      end else if (r < 12) begin
        // unsupported request answered by the port: WRAP of three beats
        if (r < 10) t = mk_read(rand_id(), region, 2, 0, 2);
        else t = mk_write(rand_id(), region, 2, 0, 2, 0);
      end else begin
        t = region_burst(region, r % 2);
      end
      env.master.issue(t);
    end
    issue_and_wait();
  endtask
endclass
