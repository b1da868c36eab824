// gib_bank_pkg: encodings shared by the submodules of one cache bank.
//
// Function: pipeline source and action codes of the tag pipeline, replay wait conditions, the
//   operation record carried from T1 to D2 with its helpers, and the largest sizes the bank's
//   own indices are declared with.
// Latency, handshakes: none (definitions only).
package gib_bank_pkg;

  // Largest replay queue of any configuration (the bank checks CFG.replay_depth against it)
  localparam int unsigned MAX_REPLAY = 32;
  localparam int unsigned RQ_IDX_W = $clog2(MAX_REPLAY);
  // Wait index: the widest of an MSHR, victim buffer or replay queue index
  localparam int unsigned WAIT_IDX_W = RQ_IDX_W;

  // Source of an operation entering T1 (input priority: fill, replay, scrub, new, prefetch)
  typedef enum logic [2:0] {
    SRC_NEW     = 3'd0,  // demand request (from the input queue, or replayed)
    SRC_PF      = 3'd1,  // prefetch (from the prefetch input queue, or replayed)
    SRC_FILL    = 3'd2,  // fill of an MSHR
    SRC_SCRUB   = 3'd3,  // write-back of a corrected or poisoned line (no response)
    SRC_REFETCH = 3'd4   // read of a clean line with an uncorrectable word, way invalidated
  } src_e;

  // Action decided at T3 and carried out at T4 (T4 may still turn it into a replay)
  typedef enum logic [3:0] {
    ACT_NONE      = 4'd0,  // bubble
    ACT_REPLAY    = 4'd1,  // put into (or back into) the replay queue
    ACT_DROP      = 4'd2,  // prefetch dropped or scrub no longer applicable
    ACT_HIT_READ  = 4'd3,  // read hit: data read, response from the hit response buffer
    ACT_HIT_WRITE = 4'd4,  // write hit: read-modify-write (or full-line write)
    ACT_MERGE     = 4'd5,  // secondary target merged into a pending MSHR
    ACT_ALLOC     = 4'd6,  // miss: MSHR allocation, victim selection and eviction
    ACT_FULL_WR   = 4'd7,  // full-line write miss: installs without a memory read
    ACT_RESP      = 4'd8,  // exclusive write (not performed) or atomic (error): response only
    ACT_FILL      = 4'd9,  // fill: install, target responses, MSHR release
    ACT_SCRUB     = 4'd10  // read-modify-write with no new data (scrub or poison)
  } act_e;

  // Replay wait condition: the entry re-enters once it clears
  typedef enum logic [2:0] {
    WAIT_NONE     = 3'd0,  // retry at once (same-set or lock hazard)
    WAIT_MSHR     = 3'd1,  // until MSHR wait_idx is released
    WAIT_MSHR_ANY = 3'd2,  // until an MSHR (and a data slot) is free
    WAIT_VB       = 3'd3,  // until victim entry wait_idx is freed (its write response)
    WAIT_VB_ANY   = 3'd4,  // until a victim entry is free
    WAIT_ENTRY    = 3'd5,  // until replay entry wait_idx (older, same line) leaves the queue
    WAIT_RSP      = 3'd6,  // until the hit response buffers have room
    WAIT_FILL     = 3'd7   // until any MSHR is released (a way reservation ends)
  } wait_e;

  // Kind of a pending scrub operation
  typedef enum logic [1:0] {
    SCRUB_NONE    = 2'd0,
    SCRUB_REWRITE = 2'd1,  // rewrite the line: corrected words fixed, uncorrectable poisoned
    SCRUB_REFETCH = 2'd2   // clean line, uncorrectable: invalidate the way and re-read memory
  } scrub_e;

  // One operation in a pipeline stage (T1 to D2). Sizes are the widest of any configuration.
  typedef struct packed {
    logic                           valid;
    src_e                           src;
    gib_pkg::line_req_t             req;        // fills: merged line in data from T4
    logic                           has_entry;  // holds replay entry rq_idx
    logic [RQ_IDX_W-1:0]            rq_idx;
    logic [gib_pkg::SET_IDX_W-1:0]  set;
    logic [gib_pkg::MSHR_IDX_W-1:0] mshr;       // fill: its MSHR; merge: matched MSHR
    gib_pkg::axi_resp_e             fill_resp;
    logic [gib_pkg::TIME_W-1:0]     fill_lat;
    logic [gib_pkg::MAX_WAYS-1:0]   way_oh;     // scrub/refetch way; from T4 data way
    // Decided at T3 (act may change at T4)
    act_e                           act;
    wait_e                          wait_kind;
    logic [WAIT_IDX_W-1:0]          wait_idx;
    logic                           blk;        // writes tags at T4: T1 idle that cycle
    logic                           sset;       // younger ops to the set must replay
    logic                           hr;         // pushes a hit read response at D2
    logic                           hw;         // pushes a hit write response at D2
    logic                           dirty;      // hit line dirty
    // Decided at T4
    logic                           rd;         // data array read at T4
    logic                           vb_wr;      // victim line to the victim buffer at D2
    logic [gib_pkg::VB_IDX_W-1:0]   vb_idx;
    logic                           st;         // data array write staged at D2
  } op_t;

  // A lookup source: reads the tags to find the line (a new request, a prefetch or a refetch)
  function automatic logic src_is_lookup(src_e s);
    return (s == SRC_NEW) || (s == SRC_PF) || (s == SRC_REFETCH);
  endfunction

  // The operation turned into a replay with wait condition w on index i
  function automatic op_t op_replay(op_t o, wait_e w, logic [WAIT_IDX_W-1:0] i);
    op_t r;
    r           = o;
    r.act       = ACT_REPLAY;
    r.wait_kind = w;
    r.wait_idx  = i;
    return r;
  endfunction

endpackage
