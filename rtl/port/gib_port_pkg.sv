// gib_port_pkg: definitions shared by the submodules of the slave port (gib_port_*).
//
// Function: burst geometry, read slot metadata and the descriptors that pass from the AR and AW
//   acceptance stages to the line splitters. Widths are fixed at the widest configuration
//   (ids_tracked <= 64, rslots <= 64, wslots <= 32); unused high bits are tied to zero.
// Latency, handshakes: none (definitions only).
package gib_port_pkg;

  localparam int unsigned PAGE_OFF_W = 12;  // byte offset within a 4 KiB page
  localparam int unsigned PAGE_W = gib_pkg::ADDR_W - PAGE_OFF_W;  // 4 KiB page number
  localparam int unsigned BEATS_W = 9;  // beat count 1..256
  localparam int unsigned LINES_W = 7;  // lines of one burst 0..65 (4 KiB, unaligned)
  localparam int unsigned WRAP_MASK_W = 8;  // WRAP container bytes - 1 (at most 256 bytes)
  localparam int unsigned MAX_IDS = 64;  // ordering table entries per channel
  localparam int unsigned ENT_W = 6;  // ordering table entry index
  localparam int unsigned GRAN_N = 4;  // 128-bit response granules per line
  localparam int unsigned MAX_TRK = 4;  // tracking table entries (CFG.snp_trk_per_port)
  localparam int unsigned TRK_IDX_W = 2;  // tracking table entry index
  localparam int unsigned RACK_DEPTH = 8;  // completed reads waiting for their RACK
  localparam int unsigned RACK_CNT_W = $clog2(RACK_DEPTH + 1);  // their count

  // Geometry of a burst, enough to step from beat to beat and from line to line.
  typedef struct packed {
    logic [gib_pkg::AXI_SIZE_W-1:0] size;       // AxSIZE
    logic                           fixed;      // FIXED: every beat at the same address
    logic                           wrap;       // WRAP burst
    logic [WRAP_MASK_W-1:0]         wrap_mask;  // WRAP: container bytes - 1
  } geom_t;

  // How the R beats of one read slot leave it: the first beat's offset in the line, the step
  // between beats (1 << size, zero for FIXED) and the offset bits that advance (63 for INCR and
  // for WRAP containers of a line or more; container - 1 for a WRAP container inside a line).
  typedef struct packed {
    logic [gib_pkg::LINE_OFF_W-1:0] start_off;
    logic [gib_pkg::AXI_SIZE_W-1:0] size;
    logic                           fixed;
    logic [gib_pkg::LINE_OFF_W-1:0] inline_mask;
    logic [7:0]                     nbeats_m1;    // beats of the slot minus one
    logic                           last;         // last slot of the burst: RLAST on its end
    logic                           err;          // no request: every beat answers SLVERR
    logic                           shared;       // RRESP[3] IsShared on every beat
    logic                           zero;         // dataless read: beats carry zero data
    logic                           multi;        // burst of more than one line request
    logic                           trk;          // tracking read: RACK releases its grant
    logic [TRK_IDX_W-1:0]           trk_idx;      // its tracking table entry
  } slot_meta_t;

  // Accepted read burst, from the AR stage to the read splitter.
  typedef struct packed {
    logic [gib_pkg::ADDR_W-1:0]     addr;
    logic [gib_pkg::AXI_LEN_W-1:0]  len;
    geom_t                          geom;
    logic [gib_pkg::SID_W-1:0]      id;
    logic [ENT_W-1:0]               ent;          // read ordering table entry
    logic                           excl;         // single-line exclusive: OP_EXCL_READ
    logic                           err;          // unsupported: SLVERR, no line request
    gib_pkg::coh_e                  coh;          // coherence kind of its line requests
    logic                           multi;        // more than one line request
    logic [TRK_IDX_W-1:0]           trk_idx;      // tracking read: its tracking table entry
    logic [gib_pkg::PC_W-1:0]       pc;
    logic [gib_pkg::PART_IDX_W-1:0] partition;
    logic                           no_prefetch;
    logic                           read_alloc;
  } rd_desc_t;

  // Accepted write burst or atomic, from the AW stage to the W collector.
  typedef struct packed {
    logic [gib_pkg::ADDR_W-1:0]     addr;
    logic [gib_pkg::AXI_LEN_W-1:0]  len;
    geom_t                          geom;
    logic [gib_pkg::SID_W-1:0]      id;
    logic [gib_pkg::WSLOT_W-1:0]    wt;           // write transaction entry (B tracking)
    gib_pkg::op_e                   op;           // OP_WRITE, OP_EXCL_WRITE or OP_ATOMIC
    logic                           drop;         // no line request; W beats consumed
    logic                           nodata;       // Evict: no W beats (with drop: none at all)
    gib_pkg::coh_e                  coh;          // coherence kind of its line requests
    logic [gib_pkg::AXI_ATOP_W-1:0] atop;
    logic [gib_pkg::AXI_SIZE_W-1:0] atom_size;    // log2 of the outbound atomic data size
    logic [gib_pkg::LINE_OFF_W-1:0] atom_first;   // atomic operand bytes in the line
    logic [gib_pkg::LINE_OFF_W-1:0] atom_last;
    logic                           rdata;        // atomic with read data (load, swap, compare)
    logic [ENT_W-1:0]               rd_ent;       // read ordering table entry of that atomic
    slot_meta_t                     rmeta;        // R beats of that atomic
    logic [gib_pkg::PC_W-1:0]       pc;
    logic [gib_pkg::PART_IDX_W-1:0] partition;
    logic                           no_prefetch;
  } wr_desc_t;

  // ACE decode of a read on a coherent port with coherence enabled (snoop filter chapter,
  // Coherent ports and the protocol subset: table of reads). unsup: not in the subset.
  typedef struct packed {
    gib_pkg::coh_e coh;
    logic          unsup;
    logic          shareable;
  } coh_dec_t;

  function automatic logic is_shareable(logic [gib_pkg::DOMAIN_W-1:0] dom);
    return (dom == gib_pkg::DOMAIN_INNER_SHAREABLE) || (dom == gib_pkg::DOMAIN_OUTER_SHAREABLE);
  endfunction

  function automatic coh_dec_t ar_coh_dec(logic [gib_pkg::ARSNOOP_W-1:0] snoop,
                                          logic [gib_pkg::DOMAIN_W-1:0] dom,
                                          logic [gib_pkg::BAR_W-1:0] bar);
    coh_dec_t d;
    d.coh       = gib_pkg::COH_NONE;
    d.unsup     = 1'b0;
    d.shareable = is_shareable(dom);
    if (!d.shareable) begin
      d.unsup = (snoop != gib_pkg::ARSNOOP_READ_ONCE);  // ReadNoSnoop is 0000
    end else begin
      case (snoop)
        gib_pkg::ARSNOOP_READ_ONCE: d.coh = gib_pkg::COH_READ_ONCE;
        gib_pkg::ARSNOOP_READ_SHARED, gib_pkg::ARSNOOP_READ_CLEAN,
        gib_pkg::ARSNOOP_READ_NOT_SHARED_DIRTY:
        d.coh = gib_pkg::COH_READ_SHARED;
        gib_pkg::ARSNOOP_READ_UNIQUE: d.coh = gib_pkg::COH_READ_UNIQUE;
        gib_pkg::ARSNOOP_CLEAN_UNIQUE, gib_pkg::ARSNOOP_MAKE_UNIQUE:
        d.coh = gib_pkg::COH_CLEAN_UNIQUE;
        default: d.unsup = 1'b1;
      endcase
    end
    if (bar != '0) d.unsup = 1'b1;
    if (d.unsup) d.coh = gib_pkg::COH_NONE;
    return d;
  endfunction

  // ACE decode of a write or atomic on a coherent port with coherence enabled (table of
  // writes). Atomics take the kind of their domain; an atomic's AWSNOOP must be 000.
  function automatic coh_dec_t aw_coh_dec(logic [gib_pkg::AWSNOOP_W-1:0] snoop,
                                          logic [gib_pkg::DOMAIN_W-1:0] dom,
                                          logic [gib_pkg::BAR_W-1:0] bar, logic atomic);
    coh_dec_t d;
    d.coh       = gib_pkg::COH_NONE;
    d.unsup     = 1'b0;
    d.shareable = is_shareable(dom);
    if (!d.shareable) begin
      d.unsup = (snoop != gib_pkg::AWSNOOP_WRITE_UNIQUE);  // WriteNoSnoop is 000
    end else if (atomic) begin
      d.coh   = gib_pkg::COH_WRITE_UNIQUE;
      d.unsup = (snoop != gib_pkg::AWSNOOP_WRITE_UNIQUE);
    end else begin
      case (snoop)
        gib_pkg::AWSNOOP_WRITE_UNIQUE, gib_pkg::AWSNOOP_WRITE_LINE_UNIQUE:
        d.coh = gib_pkg::COH_WRITE_UNIQUE;
        gib_pkg::AWSNOOP_WRITE_BACK: d.coh = gib_pkg::COH_WRITE_BACK;
        gib_pkg::AWSNOOP_WRITE_CLEAN: d.coh = gib_pkg::COH_WRITE_CLEAN;
        gib_pkg::AWSNOOP_EVICT: d.coh = gib_pkg::COH_EVICT;
        default: d.unsup = 1'b1;
      endcase
    end
    if (bar != '0) d.unsup = 1'b1;
    if (d.unsup) d.coh = gib_pkg::COH_NONE;
    return d;
  endfunction

  // Worst of two write responses: DECERR over SLVERR over OKAY; EXOKAY survives only when
  // both are EXOKAY (an exclusive write has one line, so its response is the bank's).
  function automatic gib_pkg::axi_resp_e worst_resp(gib_pkg::axi_resp_e a, gib_pkg::axi_resp_e b);
    if (a == gib_pkg::RESP_DECERR || b == gib_pkg::RESP_DECERR) return gib_pkg::RESP_DECERR;
    if (a == gib_pkg::RESP_SLVERR || b == gib_pkg::RESP_SLVERR) return gib_pkg::RESP_SLVERR;
    if (a == gib_pkg::RESP_EXOKAY && b == gib_pkg::RESP_EXOKAY) return gib_pkg::RESP_EXOKAY;
    return gib_pkg::RESP_OKAY;
  endfunction

  // Offset of the next beat within a line: the beat address aligned to the size plus the step
  // (AXI: only the first beat of an INCR burst may be unaligned); the bits under inline_mask
  // advance and wrap, the others hold. FIXED: the same offset.
  function automatic logic [gib_pkg::LINE_OFF_W-1:0] next_beat_off(
      logic [gib_pkg::LINE_OFF_W-1:0] off, logic [gib_pkg::AXI_SIZE_W-1:0] size, logic fixed,
      logic [gib_pkg::LINE_OFF_W-1:0] inline_mask);
    logic [gib_pkg::LINE_OFF_W-1:0] step;
    logic [gib_pkg::LINE_OFF_W-1:0] smask;
    logic [gib_pkg::LINE_OFF_W-1:0] sum;
    step  = gib_pkg::LINE_OFF_W'(7'd1 << size);
    smask = step - gib_pkg::LINE_OFF_W'(1'b1);
    sum   = (off & ~smask) + step;
    if (fixed) sum = off;
    return (off & ~inline_mask) | (sum & inline_mask);
  endfunction

endpackage
