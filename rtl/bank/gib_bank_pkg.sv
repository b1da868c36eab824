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
  // Wait index: the widest of an MSHR, victim buffer, replay queue or lock identifier
  localparam int unsigned WAIT_IDX_W = RQ_IDX_W;
  // Line locks of the atomics unit, by identifier {0, lock entry} or {1, atomic fetch table
  // entry} (the fetch table has one entry per write data buffer entry)
  localparam int unsigned LOCK_ID_W = gib_pkg::WDB_IDX_W + 1;
  localparam int unsigned LOCK_IDS = 2 * gib_pkg::MAX_WDB;
  // Targets of one MSHR: the primary and up to four merged secondaries
  localparam int unsigned MAX_TGTS = 5;
  localparam int unsigned TGT_CNT_W = $clog2(MAX_TGTS + 1);

  // One target of an MSHR (and of a fill response): who is answered, and on which channel
  typedef struct packed {
    logic                           wr;      // 1: write (wr_done_o), 0: read (rd_ret_o)
    logic                           excl;    // exclusive read or armed exclusive write: EXOKAY
    logic [gib_pkg::PORT_IDX_W-1:0] port;
    logic [gib_pkg::RSLOT_W-1:0]    slot;    // read slot, or write slot in the low bits
    logic [1:0]                     halves;  // read: halves returned (gib_pkg::rd_ret_halves)
    logic                           first;   // read: half of the first beat, returned first
  } mshr_tgt_t;

  // Source of an operation entering T1 (input priority: fill, replay, scrub, new, prefetch)
  typedef enum logic [2:0] {
    SRC_NEW     = 3'd0,  // demand request (from the input queue, or replayed)
    SRC_PF      = 3'd1,  // prefetch (from the prefetch input queue, or replayed)
    SRC_FILL    = 3'd2,  // fill of an MSHR
    SRC_SCRUB   = 3'd3,  // write-back of a corrected or poisoned line (no response)
    SRC_REFETCH = 3'd4,  // read of a clean line with an uncorrectable word, way invalidated
    SRC_MAINT   = 3'd5,  // maintenance step pass (gib_bank_maint): a line or a set
    SRC_ATDIRTY = 3'd6,  // dirty step of an AtomicCompare (atomics unit, in its write slot)
    SRC_SNOOP   = 3'd7   // update pass of a snoop entry whose responses are all in
  } src_e;

  // Action decided at T3 and carried out at T4 (T4 may still turn it into a replay)
  typedef enum logic [4:0] {
    ACT_NONE      = 5'd0,   // bubble
    ACT_REPLAY    = 5'd1,   // put into (or back into) the replay queue
    ACT_DROP      = 5'd2,   // prefetch dropped or scrub no longer applicable
    ACT_HIT_READ  = 5'd3,   // read hit: data read, response from the hit response buffer
    ACT_HIT_WRITE = 5'd4,   // write hit: read-modify-write (or full-line write)
    ACT_MERGE     = 5'd5,   // secondary target merged into a pending MSHR
    ACT_ALLOC     = 5'd6,   // miss: MSHR allocation, victim selection and eviction
    ACT_FULL_WR   = 5'd7,   // full-line write miss: installs without a memory read
    ACT_RESP      = 5'd8,   // exclusive write not armed, or atomic not performed: response only
    ACT_FILL      = 5'd9,   // fill: install, target responses, MSHR release
    ACT_SCRUB     = 5'd10,  // read-modify-write with no new data (scrub or poison)
    ACT_ATOMIC    = 5'd11,  // atomic hit under a line lock: read at T4, computed and written
                            // by the atomics unit after D2
    ACT_MAINT     = 5'd12,  // maintenance step: covered ways cleaned, invalidated or
                            // initialised at T4, at most one line written back
    ACT_AT_DIRTY  = 5'd13,  // dirty step of a matching AtomicCompare: dirty bit set at T4
    ACT_CAR_FILL  = 5'd14,  // cache-as-RAM miss: zero line installed in a free locked way
    ACT_LOCK_ERR  = 5'd15,  // cache-as-RAM miss without a free locked way: SLVERR, logged
    ACT_VB_READ   = 5'd16,  // read miss answered from its line's victim entry (output line RAM)
    ACT_SNOOP     = 5'd17,  // lookup that needs a snoop: a snoop entry taken at T4, replays
    ACT_SNP_UPD   = 5'd18   // update pass of a snoop entry: directory, dirty line, entry freed
  } act_e;

  // Replay wait condition: the entry re-enters once it clears
  typedef enum logic [3:0] {
    WAIT_NONE     = 4'd0,   // retry at once (same-set hazard: a stale tag read)
    WAIT_MSHR     = 4'd1,   // until MSHR wait_idx is released
    WAIT_MSHR_ANY = 4'd2,   // until an MSHR (and a data slot) is free
    WAIT_VB       = 4'd3,   // until victim entry wait_idx is freed (its write response)
    WAIT_VB_ANY   = 4'd4,   // until a victim entry is free
    WAIT_ENTRY    = 4'd5,   // until replay entry wait_idx (older, same line) leaves the queue
    WAIT_RSP      = 4'd6,   // until the hit response buffers have room
    WAIT_FILL     = 4'd7,   // until any MSHR is released (a way reservation ends)
    WAIT_LOCK     = 4'd8,   // until line lock wait_idx (LOCK_ID_W bits) is released
    WAIT_BW       = 4'd9,   // until partition wait_idx may allocate (bandwidth cap, reserve)
    WAIT_SNP      = 4'd10,  // until snoop entry wait_idx is freed (or times out)
    WAIT_SNP_ANY  = 4'd11,  // until a snoop entry is free
    WAIT_REFETCH  = 4'd12   // until a scrub queue refetch passes T4 or T4 frees a locking entry
  } wait_e;

  // Bandwidth regulation: partitions that may not allocate an MSHR now, per kind of miss
  typedef struct packed {
    logic [gib_pkg::MAX_PARTS-1:0] dem;  // demand miss: cap reached or reserve held
    logic [gib_pkg::MAX_PARTS-1:0] pf;   // prefetch: also at the cap less one or over maximum
  } bw_block_t;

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
    gib_pkg::line_req_t             req;        // header; write data in the write data buffer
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
    logic                           rf;         // may turn into a refetch at D2 (scrub entry)
    logic                           dirty;      // hit line dirty
    logic                           car;        // line in an active cache-as-RAM window (T3)
    // Snoop filter (decided at T3)
    logic                           grant;      // tracking read hit: takes a grant entry at T4
    logic                           snp_ci;     // ACT_SNOOP: CleanInvalid (else ReadClean)
    logic [gib_pkg::MAX_COH-1:0]    snp_tgt;    // ACT_SNOOP: target ports
    logic [gib_pkg::SNP_IDX_W-1:0]  snp_idx;    // update pass: its snoop entry
    logic                           snp_err;    // trigger of a timed-out snoop: SLVERR
    logic                           snooped;    // replayed after a snoop it caused: not filtered
    // Decided at T4
    logic                           rd;         // data array read at T4
    logic                           vb_wr;      // victim line to the victim buffer at D2
    logic [gib_pkg::VB_IDX_W-1:0]   vb_idx;
    logic                           st;         // data array write staged at D2
    logic                           fr;         // fill with targets: fill response at T4, D2
  } op_t;

  // Outcome of a maintenance step pass at T4, for the step unit
  typedef struct packed {
    logic                          valid;      // a step pass is in T4
    logic                          done;       // acted (ACT_MAINT); else retried or waits
    wait_e                         wait_kind;  // not done: WAIT_NONE, _MSHR, _VB, _VB_ANY
    logic [WAIT_IDX_W-1:0]         wait_idx;
    logic                          more;       // set pass: a covered dirty way remains
    logic                          wb;         // a line was written back (victim entry)
    logic [gib_pkg::SET_IDX_W-1:0] set;
    logic [gib_pkg::MAX_WAYS-1:0]  cov;        // covered ways of the pass
    logic [gib_pkg::MAX_WAYS-1:0]  resv;       // set pass: covered ways left out, reserved
    logic                          locked;     // a locked or window line left out, or a
                                               // fetch and lock that cannot lock its line
    logic                          again;      // line step: issue it again after its wait
    logic                          fetch;      // fetch and lock: MSHR allocated (waits on it)
  } mstep_res_t;

  // A lookup source: reads the tags to find the line (a new request, a prefetch or a refetch)
  function automatic logic src_is_lookup(src_e s);
    return (s == SRC_NEW) || (s == SRC_PF) || (s == SRC_REFETCH);
  endfunction

  // An operation op with action act uses its write data at D1-D2 (the data array, an MSHR
  // data slot, or the atomics unit). An atomic's allocation fetches its line only: the atomic
  // keeps its entry and uses it when it executes.
  function automatic logic op_uses_wdata(gib_pkg::op_e op, act_e act);
    if (op == gib_pkg::OP_ATOMIC) return act == ACT_ATOMIC;
    return gib_pkg::op_has_wdata(
        op
    ) && ((act == ACT_HIT_WRITE) || (act == ACT_FULL_WR) || (act == ACT_MERGE) ||
          (act == ACT_ALLOC) || (act == ACT_CAR_FILL));
  endfunction

  // A write that is performed: a plain write, or an exclusive write (which reaches a write
  // action only when the monitor is armed for it)
  function automatic logic op_is_write(gib_pkg::op_e op);
    return (op == gib_pkg::OP_WRITE) || (op == gib_pkg::OP_EXCL_WRITE);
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
