// gib_axi_seq: generator of legal AXI4 bursts (directed and random) for the master agent.
//
// Function: builds gib_axi_txn objects: directed INCR/WRAP/FIXED bursts of any size and length
//   allowed by the AMBA AXI specification, whole-line reads and writes, and random bursts in an
//   address window (narrow, unaligned, partial strobes, random AxUSER), never crossing a 4 KiB
//   boundary.
//   Random numbers come from $urandom (the test seeds it once), not from randomize().
// Latency, handshakes: none.
class gib_axi_seq;
  int unsigned bus_bytes;  // data bus width in bytes
  int unsigned id_mask;  // AXI IDs are drawn as $urandom & id_mask
  int unsigned partial_pct;  // percentage of write beats with random (partial) strobes
  int unsigned noalloc_pct;  // percentage of reads with the allocate hint clear
  int unsigned wrap_max_bytes;  // largest WRAP container generated (diagnosis; default 256)

  function new(int unsigned bus_bytes_i);
    bus_bytes      = bus_bytes_i;
    id_mask        = 8'h0f;
    partial_pct    = 25;
    noalloc_pct    = 0;
    wrap_max_bytes = 256;
  endfunction

  function int unsigned max_size();
    return $clog2(bus_bytes);
  endfunction

  // Random data on the active lanes of every beat; strobes full or random within the lanes
  function void fill_wdata(gib_axi_txn t, bit partial);
    t.wdata = new[t.beats()];
    t.wstrb = new[t.beats()];
    t.wuser = new[t.beats()];
    for (int unsigned n = 0; n < t.beats(); n++) begin
      t.wdata[n] = '0;
      t.wstrb[n] = '0;
      t.wuser[n] = '0;
      for (int unsigned w = 0; w < gib_axi_txn::DATA_W / 32; w++) t.wdata[n][w*32+:32] = $urandom;
      for (int unsigned l = t.lane_lo(n); l <= t.lane_hi(n); l++) begin
        if (!partial || ($urandom % 100) >= 30) t.wstrb[n][l] = 1'b1;
      end
    end
  endfunction

  function gib_axi_txn make(bit wr, longint addr, int unsigned len, int unsigned size,
                            int unsigned burst, logic [7:0] id);
    gib_axi_txn t;
    t           = new();
    t.is_write  = wr;
    t.addr      = addr[39:0];
    t.len       = len;
    t.size      = size;
    t.burst     = burst;
    t.id        = id;
    t.bus_bytes = bus_bytes;
    if (wr) fill_wdata(t, 1'b0);
    return t;
  endfunction

  // One whole 64-byte line as an INCR burst of full-width beats
  function gib_axi_txn line(bit wr, longint line_byte_addr, logic [7:0] id);
    return make(wr, line_byte_addr & ~longint'(63), 64 / bus_bytes - 1, max_size(),
                gib_axi_txn::INCR, id);
  endfunction

  // Random legal burst whose bytes lie in [lo, lo + span); span a multiple of 4 KiB or
  // at least 256 bytes and aligned to it
  function gib_axi_txn rand_burst(bit wr, longint lo, longint span);
    gib_axi_txn  t;
    int unsigned kind;
    int unsigned size;
    int unsigned len;
    int unsigned burst;
    longint      a;
    longint      room;
    int unsigned nb;
    kind = $urandom % 100;
    size = (kind < 60) ? max_size() : ($urandom % (max_size() + 1));
    nb   = 1 << size;
    a    = lo + (longint'($urandom) % span);
    if (kind < 55) begin
      burst = gib_axi_txn::INCR;
      // mostly short bursts, sometimes long ones
      if (($urandom % 10) == 0) len = $urandom % 64;
      else len = $urandom % 8;
      if (($urandom % 3) == 0) a = (a / nb) * nb;  // aligned start
      // stay within the 4 KiB page and the window
      room = ((a | 4095) + 1 - ((a / nb) * nb)) / nb;
      if (lo + span < (a | 4095) + 1) room = (lo + span - (a / nb) * nb) / nb;
      if (room < 1) room = 1;
      if (len + 1 > room) len = int'(room) - 1;
    end else if (kind < 80) begin
      burst = gib_axi_txn::WRAP;
      case ($urandom % 4)
        0:       len = 1;
        1:       len = 3;
        2:       len = 7;
        default: len = 15;
      endcase
      while ((len + 1) * nb > wrap_max_bytes && len > 1) len = (len - 1) / 2;
      a = (a / nb) * nb;
    end else begin
      burst = gib_axi_txn::FIXED;
      // mostly short, sometimes up to the AXI limit of 16 beats
      len   = (($urandom % 4) == 0) ? ($urandom % 16) : ($urandom % 4);
    end
    t      = make(wr, a, len, size, burst, 8'($urandom & id_mask));
    // AxUSER: random PC hash, partition (also at or above the configured count) and hint
    t.user = 16'($urandom);
    if (wr && (($urandom % 100) < partial_pct)) fill_wdata(t, 1'b1);
    if (!wr && (($urandom % 100) < noalloc_pct)) t.cache = 4'b0011;
    return t;
  endfunction
endclass
