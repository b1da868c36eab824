// gib_pkg: fixed definitions, flit formats and named configurations of Gibraltar-L2C.
//
// Function: every width, field and encoding shared between units. Flit formats carry their
//   fields at the widest size any configuration uses (eight ports, four banks, 64 read slots),
//   so that interfaces need no parameters; unused high bits are tied to zero and removed by
//   synthesis. Unit sizes come from a cfg_t parameter, chosen by name with cfg_by_name().
// Latency, handshakes: none (definitions only). cfg_check() is called at elaboration by every
//   module that takes a cfg_t and stops elaboration on an illegal parameter set.
package gib_pkg;

  // ---------------------------------------------------------------------------------------
  // Fixed definitions (all configurations)
  // ---------------------------------------------------------------------------------------
  localparam int unsigned ADDR_W = 40;  // physical address
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_OFF_W = 6;  // byte offset within a line
  localparam int unsigned LINE_ADDR_W = ADDR_W - LINE_OFF_W;  // address[39:6]
  localparam int unsigned LINE_BITS = LINE_BYTES * 8;  // 512
  localparam int unsigned PAGE_LINE_W = 6;  // 4 KiB page = 64 lines
  localparam int unsigned PAGE_ADDR_W = LINE_ADDR_W - PAGE_LINE_W;  // address[39:12]
  localparam int unsigned WORD_BITS = 64;  // ECC word
  localparam int unsigned WORDS_PER_LINE = LINE_BITS / WORD_BITS;  // 8
  localparam int unsigned ECC_CHECK_W = 8;  // (72,64) SECDED
  localparam int unsigned ECC_WORD_BITS = WORD_BITS + ECC_CHECK_W;  // 72
  localparam int unsigned ECC_LINE_BITS = WORDS_PER_LINE * ECC_WORD_BITS;  // 576
  localparam int unsigned HALF_BITS = LINE_BITS / 2;  // read return transfer: 256 bits
  localparam int unsigned HALF_RESP_N = 2;  // one response per 128 bits of a half

  // AXI slave ports
  localparam int unsigned SID_W = 8;  // slave AXI ID
  localparam int unsigned USER_W = 16;  // AxUSER
  localparam int unsigned PC_W = 12;  // PC hash / PC context
  localparam int unsigned PART_FIELD_W = 3;  // partition ID field of AxUSER
  localparam int unsigned USER_PC_LSB = 0;  // AxUSER[11:0]  PC hash
  localparam int unsigned USER_PART_LSB = 12;  // AxUSER[14:12] partition ID
  localparam int unsigned USER_NOPF_BIT = 15;  // AxUSER[15]    no-prefetch
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_CACHE_W = 4;
  localparam int unsigned AXI_PROT_W = 3;
  localparam int unsigned AXI_ATOP_W = 6;
  localparam int unsigned AXI_RESP_W = 2;
  localparam int unsigned MAX_BURST_BEATS = 256;

  // AXI master toward memory
  localparam int unsigned MID_W = 6;  // master AXI ID: {bank, entry}
  localparam int unsigned MAX_MEM_DATA_W = 256;

  // Timestamps: one free-running cycle counter, compared modulo 2^16 (age = now - stamp)
  localparam int unsigned TIME_W = 16;
  localparam int unsigned TAG_LAT_W = 10;  // saturating fill-latency field in a tag entry

  // Widest sizes of any configuration; flit fields are sized by these
  localparam int unsigned MAX_PORTS = 8;
  localparam int unsigned MAX_BANKS = 4;
  localparam int unsigned MAX_WAYS = 16;
  localparam int unsigned MAX_PARTS = 8;
  localparam int unsigned MAX_RSLOTS = 64;  // read slots per port
  localparam int unsigned MAX_WSLOTS = 32;  // write slots per port
  localparam int unsigned MAX_MSHRS = 16;  // per bank
  localparam int unsigned MAX_VICTIMS = 8;  // per bank
  localparam int unsigned MAX_WDB = 16;  // write data buffer entries per bank
  localparam int unsigned PORT_IDX_W = $clog2(MAX_PORTS);  // 3
  localparam int unsigned BANK_IDX_W = $clog2(MAX_BANKS);  // 2
  localparam int unsigned WAY_IDX_W = $clog2(MAX_WAYS);  // 4
  localparam int unsigned PART_IDX_W = $clog2(MAX_PARTS);  // 3
  localparam int unsigned RSLOT_W = $clog2(MAX_RSLOTS);  // 6
  localparam int unsigned WSLOT_W = $clog2(MAX_WSLOTS);  // 5
  localparam int unsigned MSHR_IDX_W = $clog2(MAX_MSHRS);  // 4, within a bank
  localparam int unsigned VB_IDX_W = $clog2(MAX_VICTIMS);  // 3, within a bank
  localparam int unsigned WDB_IDX_W = $clog2(MAX_WDB);  // 4, within a bank
  localparam int unsigned MAX_SETS = 1024;  // per bank
  localparam int unsigned SET_IDX_W = $clog2(MAX_SETS);  // 10
  localparam int unsigned WEIGHT_W = 4;  // crossbar port weight
  localparam int unsigned LOCK_WINDOWS = 2;  // cache-as-RAM address windows

  // ---------------------------------------------------------------------------------------
  // Encodings
  // ---------------------------------------------------------------------------------------
  typedef enum logic [AXI_RESP_W-1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  typedef enum logic [AXI_BURST_W-1:0] {
    BURST_FIXED = 2'b00,
    BURST_INCR  = 2'b01,
    BURST_WRAP  = 2'b10,
    BURST_RSVD  = 2'b11
  } axi_burst_e;

  // AWATOP[5:4]: atomic type; AWATOP[3]: endianness (store, load); AWATOP[2:0]: operation
  localparam logic [1:0] ATOP_TYPE_NONE = 2'b00;
  localparam logic [1:0] ATOP_TYPE_STORE = 2'b01;
  localparam logic [1:0] ATOP_TYPE_LOAD = 2'b10;
  localparam logic [1:0] ATOP_TYPE_SWAP_CMP = 2'b11;
  localparam logic [5:0] ATOP_SWAP = 6'b110000;
  localparam logic [5:0] ATOP_COMPARE = 6'b110001;
  localparam int unsigned ATOP_ENDIAN_BIT = 3;  // 1: big-endian operation

  typedef enum logic [2:0] {
    ATOP_OP_ADD  = 3'b000,
    ATOP_OP_CLR  = 3'b001,
    ATOP_OP_EOR  = 3'b010,
    ATOP_OP_SET  = 3'b011,
    ATOP_OP_SMAX = 3'b100,
    ATOP_OP_SMIN = 3'b101,
    ATOP_OP_UMAX = 3'b110,
    ATOP_OP_UMIN = 3'b111
  } atop_op_e;

  // Operation of a line request flit
  typedef enum logic [2:0] {
    OP_READ       = 3'd0,
    OP_WRITE      = 3'd1,
    OP_ATOMIC     = 3'd2,  // AWATOP != 0; read data returned for load, swap, compare
    OP_EXCL_READ  = 3'd3,
    OP_EXCL_WRITE = 3'd4,
    OP_PREFETCH   = 3'd5,
    OP_LOCK_FETCH = 3'd6   // maintenance fetch and lock: installs into a locked way, no target
  } op_e;

  // Prefetch insertion level
  typedef enum logic {
    INSERT_MRU = 1'b0,
    INSERT_LRU = 1'b1
  } insert_e;

  // Prefetch event types (bank -> prefetcher)
  typedef enum logic [2:0] {
    PFE_DEMAND_MISS     = 3'd0,
    PFE_DEMAND_FILL     = 3'd1,  // with access time and measured latency
    PFE_PF_FIRST_HIT    = 3'd2,  // first demand hit to a prefetched line, stored latency
    PFE_DEMAND_HIT_NOPF = 3'd3,  // demand hit to a line that was not prefetched
    PFE_PF_USEFUL       = 3'd4,  // prefetched line used by a demand access
    PFE_PF_USELESS      = 3'd5   // prefetched line evicted unused
  } pf_event_e;

  // Maintenance operation and scope
  typedef enum logic [1:0] {
    MOP_CLEAN            = 2'd0,
    MOP_INVALIDATE       = 2'd1,
    MOP_CLEAN_INVALIDATE = 2'd2,
    MOP_FETCH_LOCK       = 2'd3   // by line only: load the line into a locked way
  } maint_op_e;

  typedef enum logic [2:0] {
    MSCOPE_LINE         = 3'd0,  // by line address (one step of a range op)
    MSCOPE_SET_WAY      = 3'd1,
    MSCOPE_BANK_SWEEP   = 3'd2,  // every set and way of the bank
    MSCOPE_WAY_SHUTDOWN = 3'd3,  // stop allocation, wait fills, clean-invalidate, power down
    MSCOPE_WAY_POWERUP  = 3'd4   // power up, re-initialise tags, allow allocation
  } maint_scope_e;

  // Error event kinds (units -> register block logs and counters)
  typedef enum logic [2:0] {
    ERR_ECC_CORRECTED   = 3'd0,
    ERR_ECC_UNCORR      = 3'd1,  // uncorrectable in a line (clean or dirty)
    ERR_ECC_UNCORR_VICT = 3'd2,  // uncorrectable in a dirty victim, written back poisoned
    ERR_TAG_PARITY      = 3'd3,
    ERR_MEM_READ        = 3'd4,  // SLVERR or DECERR on a fill
    ERR_MEM_WRITE       = 3'd5,  // SLVERR or DECERR on a writeback
    ERR_LOCK_NOWAY      = 3'd6   // cache-as-RAM access found no free locked way
  } err_kind_e;

  // Poison: a poisoned word is stored with its correct check bits XOR this fixed mask, so its
  // syndrome is the mask itself: even weight and non-zero, which a Hsiao decoder (odd-weight
  // columns) always reports as uncorrectable, whatever the data word.
  localparam logic [ECC_CHECK_W-1:0] ECC_POISON_MASK = 8'b0000_0011;

  // ---------------------------------------------------------------------------------------
  // Coherence: ACE subset of the coherent ports and the snoop filter (snoop filter chapter)
  // ---------------------------------------------------------------------------------------
  localparam int unsigned MAX_COH = 4;  // coherent ports: ports 0 .. cfg.coh_ports - 1
  localparam int unsigned MAX_SNP = 4;  // snoop and grant entries per bank
  localparam int unsigned SNP_IDX_W = $clog2(MAX_SNP);  // 2
  localparam int unsigned ARSNOOP_W = 4;
  localparam int unsigned AWSNOOP_W = 3;
  localparam int unsigned ACSNOOP_W = 4;
  localparam int unsigned DOMAIN_W = 2;
  localparam int unsigned BAR_W = 2;
  localparam int unsigned CRRESP_W = 5;
  localparam int unsigned RRESP_COH_W = 2;  // RRESP[3:2]: {IsShared, PassDirty}
  localparam int unsigned SNP_TIMEOUT_W = 16;

  // AxDOMAIN
  localparam logic [DOMAIN_W-1:0] DOMAIN_NON_SHAREABLE = 2'b00;
  localparam logic [DOMAIN_W-1:0] DOMAIN_INNER_SHAREABLE = 2'b01;
  localparam logic [DOMAIN_W-1:0] DOMAIN_OUTER_SHAREABLE = 2'b10;
  localparam logic [DOMAIN_W-1:0] DOMAIN_SYSTEM = 2'b11;

  // ARSNOOP of a shareable read (inner or outer shareable domain)
  localparam logic [ARSNOOP_W-1:0] ARSNOOP_READ_ONCE = 4'b0000;
  localparam logic [ARSNOOP_W-1:0] ARSNOOP_READ_SHARED = 4'b0001;
  localparam logic [ARSNOOP_W-1:0] ARSNOOP_READ_CLEAN = 4'b0010;
  localparam logic [ARSNOOP_W-1:0] ARSNOOP_READ_NOT_SHARED_DIRTY = 4'b0011;
  localparam logic [ARSNOOP_W-1:0] ARSNOOP_READ_UNIQUE = 4'b0111;
  localparam logic [ARSNOOP_W-1:0] ARSNOOP_CLEAN_UNIQUE = 4'b1011;
  localparam logic [ARSNOOP_W-1:0] ARSNOOP_MAKE_UNIQUE = 4'b1100;

  // AWSNOOP of a shareable write (WriteNoSnoop is 000 in the non-shareable or system domain)
  localparam logic [AWSNOOP_W-1:0] AWSNOOP_WRITE_UNIQUE = 3'b000;
  localparam logic [AWSNOOP_W-1:0] AWSNOOP_WRITE_LINE_UNIQUE = 3'b001;
  localparam logic [AWSNOOP_W-1:0] AWSNOOP_WRITE_CLEAN = 3'b010;
  localparam logic [AWSNOOP_W-1:0] AWSNOOP_WRITE_BACK = 3'b011;
  localparam logic [AWSNOOP_W-1:0] AWSNOOP_EVICT = 3'b100;

  // ACSNOOP of the snoops the cache sends
  localparam logic [ACSNOOP_W-1:0] ACSNOOP_READ_CLEAN = 4'b0010;
  localparam logic [ACSNOOP_W-1:0] ACSNOOP_CLEAN_INVALID = 4'b1001;

  // CRRESP bits
  localparam int unsigned CR_DATA_TRANSFER = 0;
  localparam int unsigned CR_ERROR = 1;
  localparam int unsigned CR_PASS_DIRTY = 2;
  localparam int unsigned CR_IS_SHARED = 3;
  localparam int unsigned CR_WAS_UNIQUE = 4;

  // Coherence kind of a line request, decided by the port from the ACE fields (coherent
  // ports) or from the channel (other ports: reads are ReadOnce, writes and atomics
  // WriteUnique). COH_NONE is a non-snooping access: no snoop, no directory change.
  typedef enum logic [3:0] {
    COH_NONE         = 4'd0,  // ReadNoSnoop, WriteNoSnoop, non-shareable atomics, exclusives
    COH_READ_ONCE    = 4'd1,  // read, not cached: a unique holder is snooped (ReadClean) first
    COH_READ_SHARED  = 4'd2,  // ReadShared, ReadClean, ReadNotSharedDirty: requester a sharer
    COH_READ_UNIQUE  = 4'd3,  // ReadUnique: other holders invalidated, requester unique
    COH_CLEAN_UNIQUE = 4'd4,  // CleanUnique, MakeUnique: as ReadUnique, no data (one R beat)
    COH_WRITE_UNIQUE = 4'd5,  // WriteUnique, WriteLineUnique, shareable atomics, other ports'
                              // writes: every holder invalidated (CleanInvalid) first
    COH_WRITE_BACK   = 4'd6,  // performed only from the unique holder, which is then removed
    COH_WRITE_CLEAN  = 4'd7,  // performed only from the unique holder, which stays unique
    COH_EVICT        = 4'd8   // no data: the requester removed as a holder
  } coh_e;

  // Kinds that leave the requester holding the line: answered under a grant lock until RACK
  function automatic bit coh_is_tracking(coh_e k);
    return (k == COH_READ_SHARED) || (k == COH_READ_UNIQUE) || (k == COH_CLEAN_UNIQUE);
  endfunction

  // Snoop request: bank -> snoop crossbar -> coherent port (one flit per target port)
  typedef enum logic {
    SNP_READ_CLEAN    = 1'b0,  // holder keeps at most a clean shared copy, passes dirty data
    SNP_CLEAN_INVALID = 1'b1   // holder invalidates, passes dirty data
  } snp_kind_e;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line_addr;
    snp_kind_e              kind;
    logic [PORT_IDX_W-1:0]  port;       // target coherent port
    logic [BANK_IDX_W-1:0]  bank;       // sending bank
    logic [SNP_IDX_W-1:0]   entry;      // the bank's snoop entry
  } snp_req_t;

  // Snoop response or read acknowledge: coherent port -> snoop crossbar -> bank. The line
  // data travels beside the header (gib_snp_rsp_if.data) when cr[CR_DATA_TRANSFER] is set.
  typedef enum logic {
    SNP_RSP_SNOOP = 1'b0,  // CR (and CD) of snoop {bank, entry}
    SNP_RSP_RACK  = 1'b1   // RACK of a tracking read of line_addr: its grant is released
  } snp_rsp_kind_e;

  typedef struct packed {
    snp_rsp_kind_e             kind;
    logic [PORT_IDX_W-1:0]     port;       // answering port
    logic [BANK_IDX_W-1:0]     bank;       // destination bank (RACK: bank_of(line_addr))
    logic [SNP_IDX_W-1:0]      entry;      // SNP_RSP_SNOOP: the bank's snoop entry
    logic [CRRESP_W-1:0]       cr;         // SNP_RSP_SNOOP: CRRESP
    logic [WORDS_PER_LINE-1:0] poison;     // SNP_RSP_SNOOP with data: CDPOISON per word
    logic [LINE_ADDR_W-1:0]    line_addr;  // SNP_RSP_RACK: line of the tracking read
  } snp_rsp_t;

  // Snoop filter errors (SNP_ERR_LOG.KIND)
  typedef enum logic [1:0] {
    SNP_ERR_CR      = 2'd0,  // CRRESP.Error set
    SNP_ERR_TIMEOUT = 2'd1,  // no response within SNP_TIMEOUT cycles
    SNP_ERR_POISON  = 2'd2,  // uncorrectable word in snoop data (CDPOISON)
    SNP_ERR_RSVD    = 2'd3
  } snp_err_e;

  // Snoop filter events of one bank and cycle: bank -> register block (registered)
  typedef struct packed {
    logic                   sent;       // a snoop flit was sent
    logic                   filtered;   // a shareable request needed no snoop
    logic                   backinv;    // a back-invalidation (eviction or maintenance) began
    logic                   dirty;      // dirty data was returned by a snoop
    logic                   err_valid;  // one error event
    snp_err_e               err_kind;
    logic [PORT_IDX_W-1:0]  err_port;
    logic [LINE_ADDR_W-1:0] err_line;
  } snp_stat_t;

  // Snoop filter configuration (live fields of the registers 0x500 to 0x5FF)
  typedef struct packed {
    logic [MAX_COH-1:0]       port_en;  // SNP_CTRL.EN: the port takes part in coherence
    logic [SNP_TIMEOUT_W-1:0] timeout;  // SNP_TIMEOUT.CYCLES, 0: no limit
  } snp_cfg_t;

  // ---------------------------------------------------------------------------------------
  // Flit formats
  // ---------------------------------------------------------------------------------------
  // Line request: port -> request crossbar -> bank. One flit per line.
  typedef struct packed {
    op_e                    op;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [PORT_IDX_W-1:0]  port;         // source port
    logic [RSLOT_W-1:0]     rslot;        // read slot (reads, exclusive reads, atomics)
    logic [WSLOT_W-1:0]     wslot;        // write slot (writes, exclusive writes, atomics)
    logic [SID_W-1:0]       axi_id;
    logic [LINE_OFF_W-1:0]  byte_first;   // first byte of the access in this line
    logic [LINE_OFF_W-1:0]  byte_last;    // last byte of the access in this line
    logic                   first_half;   // reads: the half of the first beat, returned first
    logic [AXI_SIZE_W-1:0]  size;         // AxSIZE (narrow, exclusive, atomic)
    logic [AXI_ATOP_W-1:0]  atop;         // AWATOP: atomic opcode and endianness
    logic [PC_W-1:0]        pc;           // PC hash or {port, ID} context
    logic [PART_IDX_W-1:0]  partition;    // already folded into the configured range
    logic                   no_prefetch;
    logic                   read_alloc;   // AxCACHE allocate hint; 0: read without install
    insert_e                insert;       // prefetches: insertion level
    logic                   full_line;    // writes: all 64 strobes set
    coh_e                   coh;          // coherence kind (snoop filter chapter)
    logic [WDB_IDX_W-1:0]   wdb_idx;      // bank only: write data buffer entry; 0 before entry
  } line_req_t;

  // Write data of a line request: port -> request crossbar -> the bank's write data buffer.
  // It travels beside the line_req_t header of an operation for which op_has_wdata() is true
  // and is written into the buffer at bank entry; from there on only wdb_idx refers to it.
  typedef struct packed {
    logic [LINE_BYTES-1:0] strb;  // byte strobes of the line
    logic [LINE_BITS-1:0]  data;  // data at its byte lanes (atomics: the outbound operands)
  } line_wdata_t;

  // Operations whose line request carries write data (and so takes a write data credit)
  function automatic bit op_has_wdata(op_e op);
    return (op == OP_WRITE) || (op == OP_ATOMIC) || (op == OP_EXCL_WRITE);
  endfunction

  // Read return: bank -> response crossbar -> port. One transfer per half line that the line
  // request's byte range touches (rd_ret_halves): half 0, half 1, or both, first_half first.
  typedef struct packed {
    logic [PORT_IDX_W-1:0]                  port;
    logic [RSLOT_W-1:0]                     rslot;
    logic                                   half;   // 0: bytes 0-31, 1: bytes 32-63
    logic                                   last;   // no further transfer of this line follows
    logic [HALF_RESP_N-1:0][AXI_RESP_W-1:0] resp;   // [0]: bytes 0-15 of the half
    logic [HALF_BITS-1:0]                   data;
  } rd_ret_t;

  // Halves of a line that a read line request's beats use (bit h: half h is returned), from
  // its byte range. A beat never straddles a half (beats are at most 32 bytes and aligned
  // within the line), so the beats of [byte_first, byte_last] lie in these halves. The bank
  // returns exactly these halves and the port expects exactly these; an inverted range (never
  // formed) gets both.
  function automatic logic [1:0] rd_ret_halves(logic [LINE_OFF_W-1:0] byte_first,
                                               logic [LINE_OFF_W-1:0] byte_last);
    logic [1:0] h;
    h = {byte_last[LINE_OFF_W-1], !byte_first[LINE_OFF_W-1]};
    if (h == 2'b00) h = 2'b11;
    return h;
  endfunction

  // Write done: bank -> response crossbar -> port
  typedef struct packed {
    logic [PORT_IDX_W-1:0] port;
    logic [WSLOT_W-1:0]    wslot;
    axi_resp_e             resp;
  } wr_done_t;

  // Miss request: bank -> memory interface
  typedef struct packed {
    logic [MID_W-1:0]       mshr_id;    // global {bank, entry}: the master read ID
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [PART_IDX_W-1:0]  partition;  // of the request that allocated the MSHR
  } miss_req_t;

  // Fill: memory interface -> bank; valid only, a bank always takes it
  typedef struct packed {
    logic [MID_W-1:0]     mshr_id;
    axi_resp_e            resp;     // worst response over the line's beats
    logic [LINE_BITS-1:0] data;
  } fill_t;

  // Writeback: victim buffer -> memory interface
  typedef struct packed {
    logic [MID_W-1:0]          vb_id;       // global {bank, entry}: the master write ID
    logic [LINE_ADDR_W-1:0]    line_addr;
    logic [WORDS_PER_LINE-1:0] poison;      // WUSER: one bit per 64-bit word
    logic [PART_IDX_W-1:0]     partition;   // partition whose allocation evicted the line
    logic                      attributed;  // 0: written back by maintenance, no partition
    logic [LINE_BITS-1:0]      data;
  } wb_t;

  // Write done from memory: memory interface -> bank; valid only
  typedef struct packed {
    logic [MID_W-1:0] vb_id;
    axi_resp_e        resp;
  } mem_wr_done_t;

  // Prefetch event: bank -> prefetcher; valid only (dropped and counted when busy)
  typedef struct packed {
    pf_event_e              kind;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [PC_W-1:0]        pc;
    logic [PART_IDX_W-1:0]  partition;
    logic [TIME_W-1:0]      access_time;  // cycle of the demand access
    logic [TIME_W-1:0]      latency;      // measured or stored fill latency
  } pf_event_t;

  // Prefetch request: prefetcher -> request crossbar
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [PART_IDX_W-1:0]  partition;
    insert_e                insert;
  } pf_req_t;

  // Virtual-address hints (hint channel -> prefetcher hint table)
  localparam int unsigned VADDR_W = 48;  // virtual address of a core
  localparam int unsigned VPAGE_W = VADDR_W - LINE_OFF_W - PAGE_LINE_W;  // 36, vaddr[47:12]
  localparam int unsigned VAH_WINDOWS = 4;  // DRAM address windows

  typedef enum logic [1:0] {
    VAH_INSERT     = 2'd0,  // {port, vpage} maps to ppage
    VAH_INVAL_PAGE = 2'd1,  // {port, vpage} no longer mapped
    VAH_INVAL_PORT = 2'd2,  // every translation of port gone
    VAH_RESERVED   = 2'd3   // taken, no effect
  } vah_op_e;

  typedef struct packed {
    vah_op_e                op;
    logic [PORT_IDX_W-1:0]  port;
    logic [VPAGE_W-1:0]     vpage;
    logic [PAGE_ADDR_W-1:0] ppage;
  } vah_op_t;

  // Hint counters and status: prefetcher -> register block (counts of one cycle)
  localparam int unsigned VAH_CNT_IN_W = 6;  // entries of one cycle: up to 32
  localparam int unsigned VAH_ITEM_W = 5;  // items of one trigger: up to 16
  typedef struct packed {
    logic                    insert;   // an INSERT applied
    logic                    replace;  // a valid entry replaced
    logic [VAH_CNT_IN_W-1:0] inval;    // entries invalidated
    logic [VAH_CNT_IN_W-1:0] count;    // valid entries (level)
    logic                    xpage;    // a cross-page request taken by the crossbar
    logic [VAH_ITEM_W-1:0]   nohint;   // items dropped for no hint
    logic [VAH_ITEM_W-1:0]   window;   // items dropped outside the DRAM windows
  } vahint_stat_t;

  // Maintenance operation: engine -> bank
  typedef struct packed {
    maint_op_e              op;
    maint_scope_e           scope;
    logic [LINE_ADDR_W-1:0] line_addr;    // MSCOPE_LINE
    logic [SET_IDX_W-1:0]   set;          // MSCOPE_SET_WAY
    logic [WAY_IDX_W-1:0]   way;          // MSCOPE_SET_WAY, way shutdown and power-up
    logic                   incl_locked;  // also act on locked lines (lockdown chapter)
  } maint_req_t;

  // Maintenance completion: bank -> engine
  typedef struct packed {
    logic error;      // an uncorrectable word or a write error was met
    logic did_write;  // at least one dirty line was written back
    logic locked;     // a locked or window line was left, or a fetched line is not locked
  } maint_done_t;

  // Error event: bank or memory interface -> register block
  typedef struct packed {
    err_kind_e              kind;
    logic [BANK_IDX_W-1:0]  bank;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [WAY_IDX_W-1:0]   way;
    logic [2:0]             word;       // 64-bit word within the line
    logic [ECC_CHECK_W-1:0] syndrome;
  } err_event_t;

  // Per-bank performance event pulses, counted by the register block
  typedef struct packed {
    logic              hit;
    logic              miss;
    logic              fill;
    logic              writeback;
    logic [TIME_W-1:0] fill_latency;  // valid with fill
    logic              pf_dropped;    // prefetch dropped by the bank (hit, MSHR match, reserve)
  } bank_perf_t;

  // ---------------------------------------------------------------------------------------
  // Per-partition miss-bandwidth regulation
  // ---------------------------------------------------------------------------------------
  localparam int unsigned BW_LINES_W = 16;  // lines per accounting period
  localparam int unsigned BW_PERIOD_W = 20;  // accounting period in cycles
  localparam int unsigned BW_CAP_W = 5;  // waiting misses per partition per bank

  // Issue class of a partition (registered in the memory interface, sent to every bank)
  typedef enum logic [1:0] {
    BWC_MIN  = 2'd0,  // regulated, below its minimum: issued first
    BWC_NORM = 2'd1,  // not regulated, or between its minimum and its maximum
    BWC_SOFT = 2'd2,  // soft mode at its maximum: issued only when no MIN or NORM miss is
                      // offered
    BWC_HELD = 2'd3   // hard mode at its maximum: not issued until the next period
  } bw_class_e;

  // Regulation events of one cycle: memory interface -> register block counters
  typedef struct packed {
    logic                  rd_valid;    // a read line charged (AR register loaded)
    logic [PART_IDX_W-1:0] rd_part;
    logic                  wr_valid;    // a writeback charged (AW register loaded)
    logic [PART_IDX_W-1:0] wr_part;
    logic                  wr_attr;     // 0: maintenance writeback, BW_WR_OTHER
    logic                  period_end;  // last cycle of an accounting period
    logic [MAX_PARTS-1:0]  over;        // class SOFT or HELD
    logic [MAX_PARTS-1:0]  below_min;   // class MIN
    logic [MAX_PARTS-1:0]  waiting;     // a miss of the partition waits in some bank
    logic [MAX_PARTS-1:0]  held;        // held back in this cycle
  } bwreg_ev_t;

  // ---------------------------------------------------------------------------------------
  // Configuration registers (register block -> units); quasi-static, changed while idle
  // ---------------------------------------------------------------------------------------
  // Virtual-address hints: enable and DRAM address windows (page numbers, inclusive)
  typedef struct packed {
    logic                                    enable;
    logic [VAH_WINDOWS-1:0]                  win_en;
    logic [VAH_WINDOWS-1:0][PAGE_ADDR_W-1:0] win_base;
    logic [VAH_WINDOWS-1:0][PAGE_ADDR_W-1:0] win_limit;
  } vahint_cfg_t;

  // Regulation configuration (live fields of the registers 0x400 to 0x4FF)
  typedef struct packed {
    logic                                 enable;     // BW_CTRL.EN
    logic [BW_CAP_W-1:0]                  cap;        // BW_CTRL.CAP, 0 acts as 1
    logic [BW_CAP_W-1:0]                  min_resv;   // BW_CTRL.MIN_RESV
    logic [BW_PERIOD_W-1:0]               period;     // BW_PERIOD.CYCLES, 0 acts as 1
    logic [MAX_PARTS-1:0]                 part_en;    // BW_PCTRL(p).EN
    logic [MAX_PARTS-1:0]                 part_soft;  // BW_PCTRL(p).SOFT
    logic [MAX_PARTS-1:0][BW_LINES_W-1:0] max_lines;  // BW_LIMIT(p).MAX, 0 acts as 1
    logic [MAX_PARTS-1:0][BW_LINES_W-1:0] min_lines;  // BW_LIMIT(p).MIN
  } bwreg_cfg_t;

  // Way lockdown and cache-as-RAM (live). Windows: a line address la is inside when
  // ((la ^ base) & mask) == 0; the masks never cover line-address bits [5:0].
  typedef struct packed {
    logic [MAX_WAYS-1:0]                      ways;          // lock mask
    logic                                     fill_en;       // lockdown fill mode
    logic                                     fill_part_en;  // match the partition
    logic                                     fill_win_en;   // match the fill window
    logic [PART_IDX_W-1:0]                    fill_part;
    logic [LINE_ADDR_W-1:0]                   fill_base;
    logic [LINE_ADDR_W-1:0]                   fill_mask;
    logic [LOCK_WINDOWS-1:0]                  car_en;        // cache-as-RAM window active
    logic [LOCK_WINDOWS-1:0][LINE_ADDR_W-1:0] car_base;
    logic [LOCK_WINDOWS-1:0][LINE_ADDR_W-1:0] car_mask;
  } lock_cfg_t;

  // Write-back batching and DRAM self-refresh (live fields of the registers 0x3C0 to 0x3FF)
  localparam int unsigned WB_LEVEL_W = 4;
  localparam int unsigned WB_EAGER_W = 8;
  localparam int unsigned WB_HOLD_W = 20;
  localparam int unsigned WB_WAKE_W = 16;
  localparam int unsigned WB_SUM_W = 6;  // victims of every bank: MAX_BANKS * MAX_VICTIMS
  typedef struct packed {
    logic                  sr_en;           // WB_CTRL.SR_EN: mem_sr_allow may rise
    logic                  batch_en;        // WB_CTRL.BATCH_EN
    logic                  eager_en;        // WB_CTRL.EAGER_EN
    logic [WB_LEVEL_W-1:0] level;           // WB_PARAM.LEVEL, 0 acts as 1, above V as V
    logic [WB_EAGER_W-1:0] eager_interval;  // WB_PARAM.EAGER_INTERVAL, 0 acts as 1
    logic [WB_HOLD_W-1:0]  hold_cycles;     // WB_HOLD.CYCLES, 0: no limit
    logic [WB_WAKE_W-1:0]  wake_limit;      // WB_WAKE_LIMIT.CYCLES, 0: no event
  } wbatch_cfg_t;

  // Write-back batching status and events, memory interface -> register block (registered)
  typedef struct packed {
    logic                allow;         // mem_sr_allow
    logic                active;        // mem_sr_active (input register)
    logic                hold;          // batch state HOLD
    logic                sr_entry;      // mem_sr_active rose
    logic                wake_late;     // a wake waited WB_WAKE_LIMIT cycles
    logic                drain_read;    // drains by trigger (one at most a cycle)
    logic                drain_level;
    logic                drain_hold;
    logic                drain_forced;
    logic                full;          // a victim buffer full while it holds a victim
    logic [WB_SUM_W-1:0] held_inc;      // victims that became held this cycle
    logic [WB_SUM_W-1:0] held_now;      // victims held now
    logic [WB_SUM_W-1:0] eager_inc;     // eager passes that wrote a line back
  } wbatch_stat_t;

  typedef struct packed {
    lock_cfg_t                          lock;                // way lockdown, cache-as-RAM
    logic [MAX_PARTS-1:0][MAX_WAYS-1:0] part_way_mask;       // allocation ways per partition
    snp_cfg_t                           snoop;               // snoop filter
    logic [MAX_PORTS-1:0][WEIGHT_W-1:0] port_weight;         // crossbar weights (0 acts as 1)
    logic                               pf_enable;
    logic [7:0]                         pf_mru_thresh;       // confidence, fraction of 256
    logic [7:0]                         pf_lru_thresh;       // confidence, fraction of 256
    logic [7:0]                         pf_acc_lru_thresh;   // accuracy, fraction of 256
    logic [7:0]                         pf_acc_stop_thresh;  // accuracy, fraction of 256
    logic [TIME_W-1:0]                  pf_epoch;            // epoch length in cycles
    vahint_cfg_t                        vahint;              // virtual-address hints
    logic                               cg_enable;           // clock gating
    logic [7:0]                         cg_idle_cycles;      // idle cycles before gating
    wbatch_cfg_t                        wbatch;              // write-back batching
    logic                               ret_enable;          // retention on long idle
    logic [TIME_W-1:0]                  ret_idle_cycles;
    logic [7:0]                         ret_wake_cycles;
    logic                               q_clean_first;       // quiesce: clean the cache first
    logic                               q_deny_pending;      // quiesce: deny when requests wait
    logic [MAX_WAYS-1:0]                way_enable;          // way power (0: shut down)
    bwreg_cfg_t                         bwreg;               // bandwidth regulation
  } cfg_regs_t;

  // ---------------------------------------------------------------------------------------
  // Named configurations
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    int unsigned num_ports;
    int unsigned port_data_w;          // slave data width
    int unsigned mem_data_w;           // master data width
    int unsigned num_banks;
    int unsigned num_ways;
    int unsigned sets_per_bank;
    int unsigned mshrs_per_bank;
    int unsigned mshr_demand_reserve;
    int unsigned mshr_secondaries;     // secondary targets per MSHR
    int unsigned victims_per_bank;
    int unsigned victim_high_water;    // writes win over reads at or above this occupancy
    int unsigned wdb_entries;          // write data buffer entries per bank (write credits)
    int unsigned num_partitions;
    int unsigned hist_entries;
    int unsigned rslots_per_port;      // read reorder slots (lines)
    int unsigned wslots_per_port;      // write slots (lines)
    int unsigned ids_tracked;          // per-ID ordering table entries per port and channel
    int unsigned bank_queue_depth;     // credits per bank queue
    int unsigned replay_depth;
    int unsigned pf_queue_depth;
    int unsigned pf_buffer_depth;
    int unsigned pc_port_mask;         // bit p set: port p carries a PC hash in AxUSER
    int unsigned excl_entries;         // exclusive monitor entries per bank
    int unsigned dt_sets;              // delta table sets
    int unsigned dt_ways;              // delta table ways
    // Virtual-address hints
    int unsigned vah_entries;          // hint table entries
    // Snoop filter
    int unsigned coh_ports;            // coherent (ACE) ports: ports 0 .. coh_ports - 1
    int unsigned snp_entries;          // snoop and grant entries per bank
    int unsigned snp_trk_per_port;     // tracking reads a coherent port has outstanding
  } cfg_t;

  localparam cfg_t CFG_DATACENTER_NVME = '{
      num_ports: 6,
      port_data_w: 128,
      mem_data_w: 256,
      num_banks: 4,
      num_ways: 16,
      sets_per_bank: 256,
      mshrs_per_bank: 16,
      mshr_demand_reserve: 2,
      mshr_secondaries: 4,
      victims_per_bank: 8,
      victim_high_water: 6,
      wdb_entries: 16,
      num_partitions: 8,
      hist_entries: 256,
      rslots_per_port: 32,
      wslots_per_port: 16,
      ids_tracked: 16,
      bank_queue_depth: 8,
      replay_depth: 20,
      pf_queue_depth: 8,
      pf_buffer_depth: 16,
      pc_port_mask: 32'h0000_000f,
      excl_entries: 8,
      dt_sets: 64,
      dt_ways: 4,
      vah_entries: 32,
      coh_ports: 4,
      snp_entries: 4,
      snp_trk_per_port: 4
  };

  localparam cfg_t CFG_DRAMLESS_CLIENT = '{
      num_ports: 2,
      port_data_w: 64,
      mem_data_w: 64,
      num_banks: 2,
      num_ways: 4,
      sets_per_bank: 64,
      mshrs_per_bank: 4,
      mshr_demand_reserve: 2,
      mshr_secondaries: 4,
      victims_per_bank: 2,
      victim_high_water: 2,
      wdb_entries: 4,
      num_partitions: 2,
      hist_entries: 32,
      rslots_per_port: 8,
      wslots_per_port: 4,
      ids_tracked: 4,
      bank_queue_depth: 4,
      replay_depth: 8,
      pf_queue_depth: 4,
      pf_buffer_depth: 16,
      pc_port_mask: 32'h0000_0001,
      excl_entries: 2,
      dt_sets: 16,
      dt_ways: 2,
      vah_entries: 8,
      coh_ports: 1,
      snp_entries: 2,
      snp_trk_per_port: 2
  };

  // Configuration by name: "datacenter_nvme" (main) or "dramless_client" (smallest).
  // An unknown name returns a configuration with zero ports, which cfg_check() refuses.
  function automatic cfg_t cfg_by_name(string name);
    cfg_t unknown;
    unknown           = CFG_DRAMLESS_CLIENT;
    unknown.num_ports = 0;
    if (name == "datacenter_nvme") return CFG_DATACENTER_NVME;
    if (name == "dramless_client") return CFG_DRAMLESS_CLIENT;
    return unknown;
  endfunction

  function automatic bit is_pow2(int unsigned v);
    return (v != 0) && ((v & (v - 1)) == 0);
  endfunction

  // Derived sizes
  function automatic int unsigned cfg_bank_w(cfg_t c);
    return (c.num_banks > 1) ? $clog2(c.num_banks) : 1;
  endfunction
  function automatic int unsigned cfg_bank_bits(cfg_t c);  // address bits taken by the bank
    return $clog2(c.num_banks);
  endfunction
  function automatic int unsigned cfg_set_w(cfg_t c);
    return $clog2(c.sets_per_bank);
  endfunction
  function automatic int unsigned cfg_tag_w(cfg_t c);
    return LINE_ADDR_W - cfg_set_w(c) - cfg_bank_bits(c);
  endfunction
  function automatic int unsigned cfg_way_w(cfg_t c);
    return (c.num_ways > 1) ? $clog2(c.num_ways) : 1;
  endfunction
  function automatic int unsigned cfg_mshr_w(cfg_t c);
    return (c.mshrs_per_bank > 1) ? $clog2(c.mshrs_per_bank) : 1;
  endfunction
  function automatic int unsigned cfg_vb_w(cfg_t c);
    return (c.victims_per_bank > 1) ? $clog2(c.victims_per_bank) : 1;
  endfunction
  function automatic int unsigned cfg_port_beats(cfg_t c);  // slave beats per line
    return LINE_BITS / c.port_data_w;
  endfunction
  function automatic int unsigned cfg_mem_beats(cfg_t c);  // master beats per line
    return LINE_BITS / c.mem_data_w;
  endfunction
  function automatic int unsigned cfg_capacity_bytes(cfg_t c);
    return c.num_banks * c.num_ways * c.sets_per_bank * LINE_BYTES;
  endfunction
  // Tag entry: tag, valid, dirty, prefetched, fill latency, parity
  function automatic int unsigned cfg_tag_entry_w(cfg_t c);
    return cfg_tag_w(c) + 3 + TAG_LAT_W + 1;
  endfunction
  // Snoop filter directory entry of one way: holder bit per coherent port, unique, parity
  function automatic int unsigned cfg_dir_entry_w(cfg_t c);
    return c.coh_ports + 2;
  endfunction

  // Elaboration-time check of a parameter set; returns 1 when legal. Modules call it as
  //   if (!gib_pkg::cfg_check(CFG)) $error("...");  inside a generate or initial block.
  function automatic bit cfg_check(cfg_t c);
    bit ok;
    ok = 1'b1;
    ok &= (c.num_ports >= 1) && (c.num_ports <= MAX_PORTS);
    ok &= (c.port_data_w == 64) || (c.port_data_w == 128);
    ok &= (c.mem_data_w == 64) || (c.mem_data_w == 128) || (c.mem_data_w == 256);
    ok &= is_pow2(c.num_banks) && (c.num_banks <= MAX_BANKS);
    ok &= is_pow2(c.num_ways) && (c.num_ways >= 2) && (c.num_ways <= MAX_WAYS);
    ok &= is_pow2(c.sets_per_bank) && (c.sets_per_bank >= 16) && (c.sets_per_bank <= MAX_SETS);
    ok &= is_pow2(c.mshrs_per_bank) && (c.mshrs_per_bank >= 2) && (c.mshrs_per_bank <= MAX_MSHRS);
    ok &= (c.mshr_demand_reserve < c.mshrs_per_bank);
    ok &= (c.mshr_secondaries >= 1) && (c.mshr_secondaries <= 4);
    ok &= is_pow2(c.victims_per_bank) && (c.victims_per_bank <= MAX_VICTIMS);
    ok &= (c.victim_high_water >= 1) && (c.victim_high_water <= c.victims_per_bank);
    ok &= is_pow2(c.wdb_entries) && (c.wdb_entries >= 2) && (c.wdb_entries <= MAX_WDB);
    // master IDs are {bank, entry}: both indices must fit the 6-bit master ID
    ok &= (cfg_bank_bits(c) + $clog2(c.mshrs_per_bank) <= MID_W);
    ok &= (cfg_bank_bits(c) + $clog2(c.victims_per_bank) <= MID_W);
    ok &= is_pow2(c.num_partitions) && (c.num_partitions <= MAX_PARTS);
    ok &= is_pow2(c.hist_entries) && (c.hist_entries >= 8);
    ok &= (c.rslots_per_port >= 2) && (c.rslots_per_port <= MAX_RSLOTS);
    ok &= (c.wslots_per_port >= 2) && (c.wslots_per_port <= MAX_WSLOTS);
    ok &= (c.ids_tracked >= 1);
    ok &= (c.bank_queue_depth >= 2);
    // Every flit with write data that waits in the replay queue holds a write data buffer
    // entry, so at most wdb_entries of them wait there; four entries more keep room for the
    // lookups in T2 to T4 and one more, so the replay admission rule always lets reads enter
    // (Bank chapter, T1: input selection and admission)
    ok &= (c.replay_depth >= 4) && (c.replay_depth >= c.wdb_entries + 4);
    ok &= (c.pf_queue_depth >= 1);
    ok &= (c.pf_buffer_depth == 16);
    ok &= (c.pc_port_mask < (1 << c.num_ports));
    ok &= (c.excl_entries >= 1);
    ok &= is_pow2(c.dt_sets) && (c.dt_sets >= 2);
    ok &= (c.dt_ways >= 1);
    ok &= is_pow2(c.vah_entries) && (c.vah_entries >= 2) && (c.vah_entries <= 32);
    ok &= (c.coh_ports >= 1) && (c.coh_ports <= MAX_COH) && (c.coh_ports <= c.num_ports);
    ok &= (c.snp_entries >= 2) && (c.snp_entries <= MAX_SNP);
    ok &= (c.snp_trk_per_port >= 1) && (c.snp_trk_per_port <= c.rslots_per_port);
    return ok;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Bank hash: reversible XOR fold
  // ---------------------------------------------------------------------------------------
  // bank = line_addr[BB-1:0] XOR (XOR of every BB-bit group of line_addr above bit BB), where
  // BB = log2(banks). set = line_addr[BB +: set_w]; tag = the bits above the set. The fold
  // uses only bits that the set and tag keep, so {tag, set, bank} rebuilds the address.
  function automatic logic [BANK_IDX_W-1:0] bank_of(cfg_t c, logic [LINE_ADDR_W-1:0] la);
    logic        [BANK_IDX_W-1:0] acc;
    int unsigned                  bb;
    bb  = cfg_bank_bits(c);
    acc = '0;
    if (bb != 0) begin
      for (int unsigned i = 0; i < LINE_ADDR_W; i++) begin
        acc[i%bb] = acc[i%bb] ^ la[i];
      end
    end
    return acc;
  endfunction

  function automatic logic [SET_IDX_W-1:0] set_of(cfg_t c, logic [LINE_ADDR_W-1:0] la);
    logic [SET_IDX_W-1:0] s;
    s = '0;
    for (int unsigned i = 0; i < cfg_set_w(c); i++) begin
      s[i] = la[cfg_bank_bits(c)+i];
    end
    return s;
  endfunction

  // Tag of a line address, right-aligned (bits above set and bank)
  function automatic logic [LINE_ADDR_W-1:0] tag_of(cfg_t c, logic [LINE_ADDR_W-1:0] la);
    return la >> (cfg_bank_bits(c) + cfg_set_w(c));
  endfunction

  // Rebuild a line address from its tag, set and bank
  function automatic logic [LINE_ADDR_W-1:0] line_of(
      cfg_t c, logic [LINE_ADDR_W-1:0] tag, logic [SET_IDX_W-1:0] set, logic [BANK_IDX_W-1:0] bank);
    logic        [LINE_ADDR_W-1:0] la;
    logic        [ BANK_IDX_W-1:0] fold;
    int unsigned                   bb;
    int unsigned                   sw;
    bb   = cfg_bank_bits(c);
    sw   = cfg_set_w(c);
    la   = (tag << (bb + sw)) | (LINE_ADDR_W'(set) << bb);
    fold = '0;
    if (bb != 0) begin
      for (int unsigned i = 0; i < LINE_ADDR_W; i++) begin
        if (i >= bb) fold[i%bb] = fold[i%bb] ^ la[i];
      end
      for (int unsigned i = 0; i < bb; i++) begin
        la[i] = bank[i] ^ fold[i];
      end
    end
    return la;
  endfunction

  // Partition IDs at or above the configured count fold into range by bit slice
  function automatic logic [PART_IDX_W-1:0] fold_partition(cfg_t c, logic [PART_FIELD_W-1:0] part);
    return PART_IDX_W'(part & PART_FIELD_W'(c.num_partitions - 1));
  endfunction

  // PC context of a port without a PC: {port index, AXI ID} folded to 12 bits
  function automatic logic [PC_W-1:0] pc_context(logic [PORT_IDX_W-1:0] port, logic [SID_W-1:0] id);
    logic [PORT_IDX_W+SID_W-1:0] raw;
    raw = {port, id};
    return PC_W'(raw);  // 11 bits fit in 12 without folding
  endfunction

endpackage
