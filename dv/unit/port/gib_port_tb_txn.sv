// gib_port_tb_txn: one AXI4 transaction (read burst, write burst or AXI5 atomic) of the port test.
//
// Function: address-channel fields and write data as the driver sends them, the model's
//   prediction (kind, expected line requests, per-beat R mapping, local response) and the
//   progress seen on the channels (W beats sent, R beats and B received, cycle stamps).
// Latency, handshakes: none (data only).
typedef class gib_port_tb_line;

class gib_port_tb_txn;
  typedef enum int {
    K_READ,           // plain read burst: flits OP_READ
    K_EXCL_READ,      // legal exclusive read: one flit OP_EXCL_READ
    K_WRITE,          // plain write burst: flits OP_WRITE
    K_EXCL_WRITE,     // legal exclusive write: one flit OP_EXCL_WRITE
    K_ATOMIC,         // legal atomic: one flit OP_ATOMIC
    K_LOCAL_ERR,      // unsupported request: SLVERR from the port, no flit
    K_EXCL_FAIL,      // exclusive write that breaks the rules: OKAY from the port, no flit
    K_ATOMIC_ILLEGAL  // illegal atomic: SLVERR from the port, no flit
  } kind_e;

  // Address channel and write data
  bit is_write;
  logic [7:0] id;
  logic [39:0] addr;
  int unsigned len;  // AxLEN
  int unsigned size;  // AxSIZE
  int unsigned burst;  // AxBURST
  logic lock;
  logic [3:0] cache;
  logic [2:0] prot;
  logic [15:0] user;
  logic [5:0] atop;
  logic [127:0] wdata[];
  logic [15:0] wstrb[];
  int wlast_beat;  // beat on which WLAST is driven (len normally)
  int unsigned serial;

  // Prediction
  kind_e kind;
  gib_port_tb_line lines[$];  // expected line requests, in send order
  int unsigned n_rbeats;  // R beats expected (0: none)
  int beat_line[];  // per R beat: index into lines, -1: zero data local
  int unsigned beat_off[];  // per R beat: line offset of bus lane 0
  int unsigned beat_lo[];  // per R beat: first active lane
  int unsigned beat_hi[];  // per R beat: last active lane
  logic [1:0] local_resp;  // response of a locally completed request
  bit has_b;

  // Progress
  int unsigned w_sent;
  int unsigned r_got;
  bit b_got;
  longint t_addr;  // cycle of the address handshake
  longint t_first_r;
  longint t_done;
  bit addr_done;
  bit w_early;  // a W beat was offered before the AW handshake

  function new();
    id         = '0;
    addr       = '0;
    len        = 0;
    size       = 0;
    burst      = 1;
    lock       = 1'b0;
    cache      = 4'b0100;
    prot       = '0;
    user       = '0;
    atop       = '0;
    wlast_beat = -1;
    n_rbeats   = 0;
    has_b      = 1'b0;
    w_sent     = 0;
    r_got      = 0;
    b_got      = 1'b0;
    t_addr     = -1;
    t_first_r  = -1;
    t_done     = -1;
    addr_done  = 1'b0;
    w_early    = 1'b0;
    local_resp = 2'b00;
  endfunction

  function bit is_atomic();
    return is_write && (atop != 0);
  endfunction

  // Transaction complete on every channel it uses
  function bit done();
    if (!addr_done) return 1'b0;
    if (r_got < n_rbeats) return 1'b0;
    if (has_b && !b_got) return 1'b0;
    return 1'b1;
  endfunction

  function string sprint();
    return $sformatf(
        "%s#%0d id=%02h addr=%010h len=%0d size=%0d burst=%0d lock=%0b atop=%02h kind=%s",
        is_write ? "WR" : "RD",
        serial,
        id,
        addr,
        len,
        size,
        burst,
        lock,
        atop,
        kind.name()
    );
  endfunction
endclass
