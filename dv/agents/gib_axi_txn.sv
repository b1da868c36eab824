// gib_axi_txn: one AXI4 read or write burst as seen by the testbench.
//
// Function: address-channel fields, write data and strobes per beat, read data and responses
//   per beat, and the cycle stamps the reference model orders by. Burst address arithmetic
//   follows the AMBA AXI specification, section "Transfer address" (Address_N, byte lanes):
//   beat_addr(n) is Address_N, lane_lo(n)/lane_hi(n) the active byte lanes of a bus of
//   bus_bytes bytes, byte_addr(n, lane) the address of the byte on a lane.
// Latency, handshakes: none (data only).
class gib_axi_txn;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned STRB_W = DATA_W / 8;

  typedef enum int {
    FIXED = 0,
    INCR  = 1,
    WRAP  = 2
  } burst_e;

  // Address channel
  bit                          is_write;
  int unsigned                 port;  // agent index, set by the agent
  logic        [          7:0] id;
  logic        [         39:0] addr;
  int unsigned                 len;  // AxLEN: beats - 1
  int unsigned                 size;  // AxSIZE: log2(bytes per beat)
  int unsigned                 burst;  // burst_e
  logic        [          3:0] cache;
  logic        [          2:0] prot;
  logic        [         15:0] user;
  logic                        lock;
  logic        [          5:0] atop;
  int unsigned                 bus_bytes;  // data bus width in bytes
  // Write data (sized len + 1 by the creator) and read results (sized by the agent)
  logic        [   DATA_W-1:0] wdata                                  [];
  logic        [   STRB_W-1:0] wstrb                                  [];
  logic        [DATA_W/64-1:0] wuser                                  [];
  logic        [   DATA_W-1:0] rdata                                  [];
  logic        [          1:0] rresp                                  [];
  logic        [          1:0] bresp;
  int unsigned                 beats_done;
  // Cycle stamps: start (taken from the queue), address handshake, first data, completion
  longint                      t_start;
  longint                      t_addr;
  longint                      t_first;
  longint                      t_done;
  int unsigned                 serial;  // unique number per agent

  function new();
    id         = '0;
    addr       = '0;
    len        = 0;
    size       = 0;
    burst      = INCR;
    cache      = 4'b1111;
    prot       = 3'b000;
    user       = '0;
    lock       = 1'b0;
    atop       = '0;
    bus_bytes  = 16;
    bresp      = 2'b00;
    beats_done = 0;
    t_start    = -1;
    t_addr     = -1;
    t_first    = -1;
    t_done     = -1;
  endfunction

  function int unsigned beats();
    return len + 1;
  endfunction

  function int unsigned nbytes();  // bytes per beat
    return 1 << size;
  endfunction

  function longint aligned_addr();
    return (longint'(addr) / nbytes()) * nbytes();
  endfunction

  function longint wrap_boundary();
    longint span;
    span = longint'(nbytes()) * beats();
    return (longint'(addr) / span) * span;
  endfunction

  // Address_N of beat n (n counts from 0)
  function longint beat_addr(int unsigned n);
    longint span;
    case (burst)
      FIXED: return longint'(addr);
      WRAP: begin
        span = longint'(nbytes()) * beats();
        return wrap_boundary() + ((longint'(addr) - wrap_boundary() + longint'(n) * nbytes())
                                  % span);
      end
      default: begin
        if (n == 0) return longint'(addr);
        return aligned_addr() + longint'(n) * nbytes();
      end
    endcase
  endfunction

  function int unsigned lane_lo(int unsigned n);
    return int'(beat_addr(n) % bus_bytes);
  endfunction

  function int unsigned lane_hi(int unsigned n);
    longint a;
    a = (beat_addr(n) / nbytes()) * nbytes();
    return int'(a % bus_bytes) + nbytes() - 1;
  endfunction

  function longint byte_addr(int unsigned n, int unsigned lane);
    return (beat_addr(n) / bus_bytes) * bus_bytes + lane;
  endfunction

  // Lowest and highest byte address touched (used for overlap tests)
  function longint lo_addr();
    if (burst == WRAP) return wrap_boundary();
    return longint'(addr);
  endfunction

  function longint hi_addr();
    if (burst == WRAP) return wrap_boundary() + longint'(nbytes()) * beats() - 1;
    if (burst == FIXED) return aligned_addr() + nbytes() - 1;
    return aligned_addr() + longint'(nbytes()) * beats() - 1;
  endfunction

  // Checks the burst against the AXI rules; returns "" when legal
  function string rule_error();
    longint last;
    if (size > $clog2(bus_bytes)) return "AxSIZE wider than the data bus";
    if (burst > WRAP) return "reserved AxBURST";
    if (burst == WRAP) begin
      if (!(len == 1 || len == 3 || len == 7 || len == 15)) return "WRAP length not 2/4/8/16";
      if (longint'(addr) != aligned_addr()) return "WRAP start not aligned to AxSIZE";
    end
    if (burst == FIXED && len > 15) return "FIXED burst longer than 16 beats";
    if (burst == INCR) begin
      last = hi_addr();
      if ((last >> 12) != (longint'(addr) >> 12)) return "burst crosses a 4 KiB boundary";
    end
    return "";
  endfunction

  function string sprint();
    string kind;
    kind = is_write ? "WR" : "RD";
    return $sformatf(
        "%s p%0d id=%0h addr=%010h len=%0d size=%0d burst=%0d cache=%0h #%0d",
        kind,
        port,
        id,
        addr,
        len,
        size,
        burst,
        cache,
        serial
    );
  endfunction
endclass
