// gib_mem_tb_slave: AXI4 memory slave model for the memory interface's master port.
//
// Function: AR, AW and W ready with chances arready_pct, awready_pct, wready_pct. Each read gets
//   random line data and a latency in [rd_lat_min, rd_lat_max] (AR handshake in cycle t, first
//   beat valid in cycle t + latency at the earliest); beats of ready reads are sent in any order
//   across IDs, one ID picked at random per beat when interleave is set, else per burst, with
//   rvalid_pct gaps. A read gets an error (SLVERR or DECERR on one random beat, and in one of
//   three such lines the other kind on a second beat) with chance rd_err_pct, else OKAY or now
//   and then EXOKAY. W beats are assigned to AWs in AW order (AXI4
//   has no WID; W may run ahead of AW); a write is complete at its last beat and its B follows
//   after [wr_lat_min, wr_lat_max] cycles, in any order across IDs, SLVERR or DECERR with chance
//   wr_err_pct. Checks the master's burst shape (line aligned INCR of the full width, AxCACHE
//   0011, AxPROT 000), that RREADY and BREADY are high whenever a beat or a response is offered,
//   and hands every handshake to the scoreboard.
// Timing: step() once per rising edge with the cycle's samples; the output fields are the values
//   to drive for the next cycle.
class gib_mem_tb_slave;
  typedef struct {
    int unsigned        id;
    longint             ready_cyc;
    int unsigned        beat;
    logic [255:0]       data[8];
    gib_pkg::axi_resp_e resp[8];
  } rd_t;

  typedef struct {
    int unsigned id;
    int unsigned beat;
  } aw_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
    bit           last;
    logic [3:0]   user;
  } w_t;

  typedef struct {
    int unsigned        id;
    longint             ready_cyc;
    gib_pkg::axi_resp_e resp;
  } b_t;

  gib_pkg::cfg_t cfg;
  gib_mem_tb_sb sb;
  int unsigned beats;
  logic [2:0] size;
  // Knobs
  int unsigned arready_pct;
  int unsigned awready_pct;
  int unsigned wready_pct;
  int unsigned rvalid_pct;
  int unsigned bvalid_pct;
  int unsigned rd_lat_min;
  int unsigned rd_lat_max;
  int unsigned wr_lat_min;
  int unsigned wr_lat_max;
  int unsigned rd_err_pct;
  int unsigned wr_err_pct;
  bit interleave;
  // Samples of the cycle (set by the top)
  bit arvalid;
  logic [5:0] arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  bit rready;
  bit awvalid;
  logic [5:0] awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  bit wvalid;
  logic [255:0] wdata;
  logic [31:0] wstrb;
  bit wlast;
  logic [3:0] wuser;
  bit bready;
  // Outputs (driven for the next cycle)
  bit arready;
  bit awready;
  bit wready;
  bit rvalid;
  logic [5:0] rid;
  logic [255:0] rdata;
  gib_pkg::axi_resp_e rresp;
  bit rlast;
  bit bvalid;
  logic [5:0] bid;
  gib_pkg::axi_resp_e bresp;
  // State
  rd_t rd_q[$];
  int cur;  // index in rd_q of the read whose beat is offered, -1 if none
  int burst_id;  // read being streamed without interleave, -1 if none
  aw_t aw_q[$];
  w_t w_q[$];
  b_t b_q[$];
  int bcur;
  // Statistics
  longint r_beats;
  longint ar_count;
  longint aw_count;

  function new(gib_pkg::cfg_t cfg_i, gib_mem_tb_sb sb_i);
    cfg         = cfg_i;
    sb          = sb_i;
    beats       = gib_pkg::cfg_mem_beats(cfg);
    size        = 3'($clog2(cfg.mem_data_w / 8));
    arready_pct = 100;
    awready_pct = 100;
    wready_pct  = 100;
    rvalid_pct  = 100;
    bvalid_pct  = 100;
    rd_lat_min  = 10;
    rd_lat_max  = 10;
    wr_lat_min  = 5;
    wr_lat_max  = 5;
    rd_err_pct  = 0;
    wr_err_pct  = 0;
    interleave  = 1'b1;
    arready     = 1'b0;
    awready     = 1'b0;
    wready      = 1'b0;
    rvalid      = 1'b0;
    bvalid      = 1'b0;
    cur         = -1;
    burst_id    = -1;
    bcur        = -1;
    r_beats     = 0;
    ar_count    = 0;
    aw_count    = 0;
  endfunction

  // Reset with the memory interface: every read, write and response in flight is dropped
  function void reset();
    rd_q.delete();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    cur      = -1;
    burst_id = -1;
    bcur     = -1;
    arready  = 1'b0;
    awready  = 1'b0;
    wready   = 1'b0;
    rvalid   = 1'b0;
    bvalid   = 1'b0;
  endfunction

  function bit idle();
    return rd_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && b_q.size() == 0;
  endfunction

  function void check_shape(longint now, string ch, logic [39:0] addr, logic [7:0] len,
                            logic [2:0] sz, logic [1:0] burst, logic [3:0] cache, logic [2:0] prot);
    if (addr[5:0] != 0 || len != beats - 1 || sz != size || burst != gib_pkg::BURST_INCR) begin
      sb.error(
          now, $sformatf(
          "%s burst addr 0x%010h len %0d size %0d burst %0d: not one line", ch, addr, len, sz, burst
          ));
    end
    if (cache != 4'b0011 || prot != 3'b000) begin
      sb.error(now, $sformatf("%s cache %b prot %b, expected 0011 and 000", ch, cache, prot));
    end
  endfunction

  function void new_read(longint now);
    rd_t         r;
    int unsigned bad;
    int unsigned bad2;
    r.id = arid;
    r.ready_cyc = now + $urandom_range(rd_lat_max, rd_lat_min);
    r.beat = 0;
    bad = (rd_err_pct != 0 && $urandom_range(99) < rd_err_pct) ? $urandom_range(beats - 1) : beats;
    for (int unsigned i = 0; i < beats; i++) begin
      for (int unsigned k = 0; k < 256; k += 32) r.data[i][k+:32] = $urandom();
      r.resp[i] = ($urandom_range(15) == 0) ? gib_pkg::RESP_EXOKAY : gib_pkg::RESP_OKAY;
      if (i == bad) r.resp[i] = $urandom_range(1) ? gib_pkg::RESP_SLVERR : gib_pkg::RESP_DECERR;
    end
    // Now and then both error kinds in one line, in either order (DECERR must win)
    if (bad < beats && beats > 1 && $urandom_range(2) == 0) begin
      bad2 = (bad + $urandom_range(beats - 1, 1)) % beats;
      r.resp[bad2] = (r.resp[bad] == gib_pkg::RESP_SLVERR) ? gib_pkg::RESP_DECERR :
          gib_pkg::RESP_SLVERR;
    end
    rd_q.push_back(r);
  endfunction

  // Read to offer a beat of in the next cycle (index into rd_q, -1 if none)
  function int next_read(longint now);
    int cand[$];
    if (!interleave && burst_id >= 0) begin
      foreach (rd_q[i]) if (rd_q[i].id == burst_id) return i;
    end
    foreach (rd_q[i]) if (rd_q[i].ready_cyc <= now + 1) cand.push_back(i);
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  function void step_read(longint now);
    if (arvalid && arready) begin
      ar_count++;
      check_shape(now, "AR", araddr, arlen, arsize, arburst, arcache, arprot);
      sb.ar_seen(now, arid, araddr);
      new_read(now);
    end
    if (rvalid) begin
      if (!rready) begin
        sb.error(now, "RREADY low while a beat is offered (must be held high)");
      end else begin
        r_beats++;
        sb.r_beat(now, rd_q[cur].id, rd_q[cur].beat, rdata, rresp, rlast);
        rd_q[cur].beat++;
        burst_id = rd_q[cur].id;
        if (rlast) begin
          rd_q.delete(cur);
          burst_id = -1;
        end
        cur = -1;
      end
    end
    // The beat on offer stays until taken
    if (!(rvalid && !rready)) begin
      rvalid = 1'b0;
      if ($urandom_range(99) < rvalid_pct) begin
        cur = next_read(now);
        if (cur >= 0) begin
          rvalid = 1'b1;
          rid    = rd_q[cur].id;
          rdata  = rd_q[cur].data[rd_q[cur].beat];
          rresp  = rd_q[cur].resp[rd_q[cur].beat];
          rlast  = rd_q[cur].beat == beats - 1;
        end
      end
    end
    arready = $urandom_range(99) < arready_pct;
  endfunction

  function void step_write(longint now);
    w_t w;
    b_t b;
    if (awvalid && awready) begin
      aw_t a;
      aw_count++;
      check_shape(now, "AW", awaddr, awlen, awsize, awburst, awcache, awprot);
      sb.aw_seen(now, awid, awaddr);
      a.id   = awid;
      a.beat = 0;
      aw_q.push_back(a);
    end
    if (wvalid && wready) begin
      w.data = wdata;
      w.strb = wstrb;
      w.last = wlast;
      w.user = wuser;
      w_q.push_back(w);
    end
    // Assign W beats to AWs in AW order
    while (aw_q.size() != 0 && w_q.size() != 0) begin
      w = w_q.pop_front();
      sb.w_beat(now, aw_q[0].id, aw_q[0].beat, w.data, w.strb, w.last, w.user);
      aw_q[0].beat++;
      if (aw_q[0].beat == beats) begin
        b.id        = aw_q[0].id;
        b.ready_cyc = now + $urandom_range(wr_lat_max, wr_lat_min);
        b.resp      = gib_pkg::RESP_OKAY;
        if (wr_err_pct != 0 && $urandom_range(99) < wr_err_pct) begin
          b.resp = $urandom_range(1) ? gib_pkg::RESP_SLVERR : gib_pkg::RESP_DECERR;
        end
        b_q.push_back(b);
        void'(aw_q.pop_front());
      end
    end
    if (bvalid) begin
      if (!bready) begin
        sb.error(now, "BREADY low while a response is offered (must be held high)");
      end else begin
        sb.b_sent(now, b_q[bcur].id, b_q[bcur].resp);
        b_q.delete(bcur);
        bcur = -1;
      end
    end
    if (!(bvalid && !bready)) begin
      int cand[$];
      bvalid = 1'b0;
      foreach (b_q[i]) if (b_q[i].ready_cyc <= now + 1) cand.push_back(i);
      if (cand.size() != 0 && $urandom_range(99) < bvalid_pct) begin
        bcur   = cand[$urandom_range(cand.size()-1)];
        bvalid = 1'b1;
        bid    = b_q[bcur].id;
        bresp  = b_q[bcur].resp;
      end
    end
    awready = $urandom_range(99) < awready_pct;
    wready  = $urandom_range(99) < wready_pct;
  endfunction

  function void step(longint now);
    step_read(now);
    step_write(now);
  endfunction
endclass
