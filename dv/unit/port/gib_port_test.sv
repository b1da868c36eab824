// gib_port_test: base class of the port unit tests.
//
// Function: holds the environment and builds transactions for the tests: reads, writes (random
//   data, strobes random on every lane including inactive ones, or all set), atomics and random
//   legal bursts of every type, size, length and alignment. run() is the test body; it returns
//   after every transaction has completed or the cycle limit has passed.
// Latency, handshakes: none (test sequencing).
class gib_port_test;
  gib_port_tb_env env;
  gib_port_tb_cfg cfg;
  string          name;
  longint         limit;  // cycle limit of wait_idle

  function new(gib_port_tb_env e);
    env   = e;
    cfg   = e.cfg;
    name  = "base";
    limit = 200000;
  endfunction

  virtual task run();
    cfg.error("test", "base test has no body");
  endtask

  function int unsigned bus_size();
    return (cfg.bus_bytes == 16) ? 4 : 3;
  endfunction

  function logic [15:0] rand_user();
    return 16'(gib_port_tb_cfg::rnd());
  endfunction

  function gib_port_tb_txn mk_read(logic [7:0] id, longint addr, int unsigned len,
                                   int unsigned size, int unsigned burst);
    gib_port_tb_txn t;
    t          = new();
    t.is_write = 1'b0;
    t.id       = id;
    t.addr     = 40'(addr);
    t.len      = len;
    t.size     = size;
    t.burst    = burst;
    t.user     = rand_user();
    t.cache    = 4'(gib_port_tb_cfg::rnd());
    t.prot     = 3'(gib_port_tb_cfg::rnd());
    return t;
  endfunction

  // strb_mode: 0 random on every lane, 1 all set, 2 none set
  function gib_port_tb_txn mk_write(logic [7:0] id, longint addr, int unsigned len,
                                    int unsigned size, int unsigned burst, int unsigned strb_mode);
    gib_port_tb_txn t;
    t          = new();
    t.is_write = 1'b1;
    t.id       = id;
    t.addr     = 40'(addr);
    t.len      = len;
    t.size     = size;
    t.burst    = burst;
    t.user     = rand_user();
    t.cache    = 4'(gib_port_tb_cfg::rnd());
    t.prot     = 3'(gib_port_tb_cfg::rnd());
    t.wdata    = new[len + 1];
    t.wstrb    = new[len + 1];
    foreach (t.wdata[i]) begin
      t.wdata[i] = {
        gib_port_tb_cfg::rnd(),
        gib_port_tb_cfg::rnd(),
        gib_port_tb_cfg::rnd(),
        gib_port_tb_cfg::rnd()
      };
      case (strb_mode)
        1: t.wstrb[i] = '1;
        2: t.wstrb[i] = '0;
        default:
        t.wstrb[i] = (gib_port_tb_cfg::rnd() % 4 == 0) ? 16'hffff : 16'(gib_port_tb_cfg::rnd());
      endcase
    end
    return t;
  endfunction

  // Atomic: kind 1 store, 2 load, 3 swap, 4 compare; outbound size in bytes; offset in the line
  function gib_port_tb_txn mk_atomic(logic [7:0] id, longint line_base, int unsigned kind,
                                     bit big_endian, int unsigned op, int unsigned outb,
                                     int unsigned off);
    gib_port_tb_txn t;
    int unsigned    nbeats;
    int unsigned    sz;
    int unsigned    burst;
    if (kind == 4 && outb > cfg.bus_bytes) begin
      nbeats = outb / cfg.bus_bytes;
      sz     = bus_size();
      burst  = ((off % outb) == 0) ? 1 : 2;
    end else begin
      nbeats = 1;
      sz     = gib_port_tb_model::log2i(outb);
      burst  = 1;
    end
    t = mk_write(id, line_base + off, nbeats - 1, sz, burst, 1);
    case (kind)
      1:       t.atop = {2'b01, big_endian, 3'(op)};
      2:       t.atop = {2'b10, big_endian, 3'(op)};
      3:       t.atop = 6'b110000;
      default: t.atop = 6'b110001;
    endcase
    return t;
  endfunction

  function longint rand_addr();
    longint a;
    a = {gib_port_tb_cfg::rnd(), gib_port_tb_cfg::rnd()};
    a = a & 64'h0000_00FF_FFFF_FFFF;
    // keep some traffic on a small set of lines so that IDs and banks mix
    if (gib_port_tb_cfg::rnd() % 2 == 0)
      a = (a & 64'h0000_0000_0000_3FFF) | 64'h0000_0012_3400_0000;
    return a;
  endfunction

  function logic [7:0] rand_id();
    logic [7:0] ids[8] = '{8'h00, 8'h01, 8'h02, 8'h03, 8'h7f, 8'h80, 8'hfe, 8'hff};
    return ids[gib_port_tb_cfg::rnd()%8];
  endfunction

  // A random burst of any legal type, size, length and alignment
  function gib_port_tb_txn rand_burst(bit is_write);
    int unsigned    burst;
    int unsigned    size;
    int unsigned    len;
    int unsigned    r;
    longint         a;
    gib_port_tb_txn t;
    r     = gib_port_tb_cfg::rnd() % 100;
    burst = (r < 70) ? 1 : (r < 85) ? 2 : 0;
    size  = gib_port_tb_cfg::rnd() % (bus_size() + 1);
    if (gib_port_tb_cfg::rnd() % 2 == 0) size = bus_size();
    r = gib_port_tb_cfg::rnd() % 100;
    if (burst == 2) begin
      len = (r < 25) ? 1 : (r < 50) ? 3 : (r < 75) ? 7 : 15;
    end else if (burst == 0) begin
      len = gib_port_tb_cfg::rnd() % 16;
    end else begin
      if (r < 35) len = 0;
      else if (r < 60) len = 1 + gib_port_tb_cfg::rnd() % 3;
      else if (r < 85) len = 4 + gib_port_tb_cfg::rnd() % 12;
      else len = 16 + gib_port_tb_cfg::rnd() % 240;
    end
    a = rand_addr();
    if (burst == 2) a = a & ~((longint'(1) << size) - 1);
    else if (gib_port_tb_cfg::rnd() % 3 == 0) a = a & ~((longint'(1) << size) - 1);
    if (is_write)
      t = mk_write(rand_id(), a, len, size, burst, (gib_port_tb_cfg::rnd() % 5 == 0) ? 1 : 0);
    else t = mk_read(rand_id(), a, len, size, burst);
    return t;
  endfunction

  task issue_and_wait();
    bit ok;
    env.wait_idle(limit, ok);
  endtask
endclass
