// gib_ace_l1_op: one operation of the core behind an L1 model (gib_ace_l1), or one ACE
// transaction of that L1 on its port.
//
// Function: a CPU operation (load, store, non-cached access, atomic, eviction, flush) with its
//   operands and results, queued by a test and completed by the L1 model; and, for a
//   transaction on the port, its ACE kind, line, burst fields, write data, the read data and
//   responses per beat, the ID and the cycle stamps. The L1 model owns every field after the
//   operation is queued; the test reads the results once done is 1.
// Latency, handshakes: none (data only).
class gib_ace_l1_op;
  // CPU operations
  typedef enum int {
    OP_LOAD,
    OP_STORE,
    OP_LOAD_LINE,
    OP_STORE_LINE,
    OP_READ_ONCE,
    OP_READ_NOSNOOP,
    OP_WRITE_UNIQUE,
    OP_WRITE_NOSNOOP,
    OP_ATOMIC,
    OP_EVICT,
    OP_FLUSH
  } op_e;
  // Port transactions (ACE kinds of the snoop filter chapter's tables)
  typedef enum int {
    TX_READ_SHARED,
    TX_READ_UNIQUE,
    TX_CLEAN_UNIQUE,
    TX_MAKE_UNIQUE,
    TX_READ_ONCE,
    TX_READ_NOSNOOP,
    TX_WRITE_UNIQUE,
    TX_WRITE_NOSNOOP,
    TX_WRITE_BACK,
    TX_EVICT,
    TX_ATOMIC
  } tx_e;

  // CPU operation
  op_e                  op;
  longint               addr;
  int unsigned          n;  // bytes (1, 2, 4, 8) or 64 for the line operations
  logic         [511:0] data;  // store data / load result, byte k of the access at [8k+:8]
  logic         [ 63:0] cmp;  // AtomicCompare: the compare value
  logic         [  5:0] atop;
  bit                   nonshare;  // OP_ATOMIC: non-shareable (AWDOMAIN 00), else shareable
  logic         [  1:0] resp;  // worst RRESP[1:0] or BRESP of a non-cached access or atomic
  bit                   done;
  longint               t_queued;
  longint               t_done;
  // Port transaction
  tx_e                  tx;
  gib_ace_l1_op         parent;  // the CPU operation the transaction serves (null: eviction)
  longint               line;  // line address (byte address >> 6)
  logic         [  7:0] id;
  logic         [ 39:0] axaddr;
  int unsigned          len;
  int unsigned          size;
  int unsigned          burst;
  bit                   has_w;  // W beats follow the AW (every write but Evict)
  bit                   has_r;  // R beats (reads, and atomics with read data)
  logic         [255:0] wdata                                                                [];
  logic         [ 31:0] wstrb                                                                [];
  logic         [255:0] rdata                                                                [];
  logic         [  3:0] rresp                                                                [];
  int unsigned          beats_done;
  int unsigned          w_done;
  bit                   b_seen;
  int unsigned          way;  // fills: the way reserved for the line
  gib_axi_txn           axi;  // the same burst for the checkers (built by the L1 model)
  longint               t_addr;

  function new(op_e op_i = OP_LOAD);
    op         = op_i;
    addr       = 0;
    n          = 0;
    data       = '0;
    cmp        = '0;
    atop       = '0;
    nonshare   = 1'b0;
    resp       = '0;
    done       = 1'b0;
    t_queued   = -1;
    t_done     = -1;
    parent     = null;
    line       = 0;
    id         = '0;
    beats_done = 0;
    w_done     = 0;
    b_seen     = 1'b0;
    has_w      = 1'b0;
    has_r      = 1'b0;
    way        = 0;
    axi        = null;
    t_addr     = -1;
  endfunction

  function int unsigned beats();
    return len + 1;
  endfunction

  static function string tx_name(tx_e k);
    case (k)
      TX_READ_SHARED:   return "ReadShared";
      TX_READ_UNIQUE:   return "ReadUnique";
      TX_CLEAN_UNIQUE:  return "CleanUnique";
      TX_MAKE_UNIQUE:   return "MakeUnique";
      TX_READ_ONCE:     return "ReadOnce";
      TX_READ_NOSNOOP:  return "ReadNoSnoop";
      TX_WRITE_UNIQUE:  return "WriteUnique";
      TX_WRITE_NOSNOOP: return "WriteNoSnoop";
      TX_WRITE_BACK:    return "WriteBack";
      TX_EVICT:         return "Evict";
      default:          return "Atomic";
    endcase
  endfunction

  function string sprint();
    return $sformatf(
        "%s line %010h addr %010h id %0h len %0d size %0d",
        tx_name(
            tx
        ),
        line << 6,
        axaddr,
        id,
        len,
        size
    );
  endfunction
endclass
