// gib_bank_tb_mem: memory interface and memory stand-in of the bank testbench.
//
// Function: takes miss requests and writebacks with a random ready, keeps its own memory image
//   (updated when a writeback's write response is sent), answers each miss with a fill after a
//   random latency, in random order across MSHRs, at most one fill per CFG mem_beats cycles
//   (never backpressuring the bank), and each writeback with a write done after a random delay.
//   Fills of lines in the error map carry SLVERR or DECERR. Checks at the memory side: the MSHR
//   and victim IDs name this bank and an entry in range that is not in use; no two outstanding
//   reads or writebacks of one line; a read of a line whose writeback has not had its write
//   response yet is a failure (Ordering and hazards, victim buffer is probed until the write
//   response); every writeback is checked by the reference.
// Timing: sample() reads the handshakes of the cycle that ended; drive() sets the next cycle's
//   readies, fill and write done with non-blocking assignments.
class gib_bank_tb_mem;
  typedef struct {
    logic [33:0]        la;
    longint             t_req;
    longint             due;
    logic [511:0]       data;
    gib_pkg::axi_resp_e resp;
  } miss_t;
  typedef struct {
    logic [33:0]  la;
    longint       t_req;
    longint       due;
    logic [511:0] data;
  } wb_t;

  virtual gib_miss_req_if miss_vif;
  virtual gib_fill_if fill_vif;
  virtual gib_wb_if wb_vif;
  virtual gib_mem_wr_done_if wbd_vif;
  gib_bank_tb_cfg cfg;
  gib_bank_tb_ref ref_m;
  logic [511:0] image[logic [33:0]];
  gib_pkg::axi_resp_e err_map[logic [33:0]];  // fills of these lines fail with the code
  miss_t miss_out[int];  // by MSHR entry
  wb_t wb_out[int];  // by victim entry
  // Knobs
  int unsigned miss_ready_pct;
  int unsigned wb_ready_pct;
  int unsigned fill_lat_min;
  int unsigned fill_lat_max;
  int unsigned wbd_lat_min;
  int unsigned wbd_lat_max;
  int unsigned fill_gap;  // at least this many cycles from one fill to the next
  bit hold_fills;
  bit hold_wbd;
  // Statistics and event log
  longint n_miss;
  longint n_fill;
  longint n_fill_err;
  longint n_wb;
  longint n_wbd;
  int unsigned max_miss_out;
  int unsigned max_wb_out;
  int unsigned wb_out_prev;  // outstanding writebacks in the cycle before the last sample
  int unsigned wb_out_cur;
  int unsigned miss_out_prev;
  int unsigned miss_out_cur;
  int unsigned n_miss_of[logic [33:0]];
  longint t_miss_of[logic [33:0]];  // cycle of the latest miss request of a line
  longint t_fill_of[logic [33:0]];  // cycle of the latest fill of a line
  longint t_wbd_of[logic [33:0]];  // cycle of the latest write done of a line
  longint t_wb_of[logic [33:0]];  // cycle of the latest writeback taken of a line
  longint last_fill;
  int fill_drv;  // entry whose fill is driven this cycle, -1 none
  int wbd_drv;

  function new(gib_bank_tb_cfg c, gib_bank_tb_ref r, virtual gib_miss_req_if mv,
               virtual gib_fill_if fv, virtual gib_wb_if wv, virtual gib_mem_wr_done_if dv);
    cfg            = c;
    ref_m          = r;
    miss_vif       = mv;
    fill_vif       = fv;
    wb_vif         = wv;
    wbd_vif        = dv;
    miss_ready_pct = 100;
    wb_ready_pct   = 100;
    fill_lat_min   = 20;
    fill_lat_max   = 120;
    wbd_lat_min    = 10;
    wbd_lat_max    = 80;
    fill_gap       = c.mem_beats;
    hold_fills     = 1'b0;
    hold_wbd       = 1'b0;
    n_miss         = 0;
    n_fill         = 0;
    n_fill_err     = 0;
    n_wb           = 0;
    n_wbd          = 0;
    max_miss_out   = 0;
    max_wb_out     = 0;
    wb_out_prev    = 0;
    wb_out_cur     = 0;
    miss_out_prev  = 0;
    miss_out_cur   = 0;
    last_fill      = -1000;
    fill_drv       = -1;
    wbd_drv        = -1;
  endfunction

  function logic [511:0] read_image(logic [33:0] la);
    if (image.exists(la)) return image[la];
    return gib_bank_tb_ref::mem_init(la);
  endfunction

  function int unsigned misses_of(logic [33:0] la);
    if (n_miss_of.exists(la)) return n_miss_of[la];
    return 0;
  endfunction

  function bit idle();
    return miss_out.size() == 0 && wb_out.size() == 0;
  endfunction

  function void drive_idle();
    miss_vif.ready <= 1'b0;
    wb_vif.ready   <= 1'b0;
    fill_vif.valid <= 1'b0;
    fill_vif.flit  <= '0;
    wbd_vif.valid  <= 1'b0;
    wbd_vif.flit   <= '0;
    fill_drv = -1;
    wbd_drv  = -1;
  endfunction

  function int entry_of(logic [5:0] id, int unsigned entries, string what);
    int ew;
    int e;
    int b;
    ew = $clog2(entries);
    e  = int'(id) % int'(entries);
    b  = int'(id) >> ew;
    cfg.checks++;
    if (b != int'(cfg.bank_index)) begin
      cfg.error("mem", $sformatf(
                "%s ID 0x%02h names bank %0d, not this bank %0d", what, id, b, cfg.bank_index));
      return -1;
    end
    return e;
  endfunction

  // Reset of the bank in the middle of a test: writebacks already taken are written to the
  // memory image (memory keeps them), reads in flight are forgotten with their fills
  function void reset_traffic();
    foreach (wb_out[i]) image[wb_out[i].la] = wb_out[i].data;
    wb_out.delete();
    miss_out.delete();
    fill_drv      = -1;
    wbd_drv       = -1;
    n_miss        = 0;
    n_fill        = 0;
    n_fill_err    = 0;
    n_wb          = 0;
    n_wbd         = 0;
    wb_out_prev   = 0;
    wb_out_cur    = 0;
    miss_out_prev = 0;
    miss_out_cur  = 0;
  endfunction

  function void sample ();
    wb_out_prev   = wb_out_cur;
    wb_out_cur    = wb_out.size();
    miss_out_prev = miss_out_cur;
    miss_out_cur  = miss_out.size();
    // Requests of the cycle that ended, then the fill and write done driven in it (an entry is
    // free for reuse only from the next cycle)
    if (miss_vif.valid === 1'b1 && miss_vif.ready === 1'b1) take_miss(miss_vif.flit);
    else if ($isunknown(miss_vif.valid)) cfg.error("mem", "miss_o.valid is unknown");
    if (wb_vif.valid === 1'b1 && wb_vif.ready === 1'b1) take_wb(wb_vif.flit);
    else if ($isunknown(wb_vif.valid)) cfg.error("mem", "wb_o.valid is unknown");
    if (fill_drv >= 0) begin
      miss_out.delete(fill_drv);
      fill_drv = -1;
    end
    if (wbd_drv >= 0) begin
      image[wb_out[wbd_drv].la]    = wb_out[wbd_drv].data;
      t_wbd_of[wb_out[wbd_drv].la] = cfg.cyc;
      wb_out.delete(wbd_drv);
      wbd_drv = -1;
    end
  endfunction

  function void take_miss(gib_pkg::miss_req_t f);
    int           e;
    miss_t        m;
    logic  [33:0] la;
    la = f.line_addr;
    e  = entry_of(f.mshr_id, cfg.mshrs, "miss request");
    if (cfg.trace) cfg.info("mem", $sformatf("miss entry %0d line 0x%09h", e, la));
    if (e < 0) return;
    cfg.checks++;
    if (!cfg.in_bank(la))
      cfg.error("mem", $sformatf("miss request for line 0x%09h of another bank", la));
    if (miss_out.exists(e)) begin
      cfg.error("mem", $sformatf(
                {
                  "miss request on MSHR entry %0d (line 0x%09h) while its read of line 0x%09h is ",
                  "outstanding"
                },
                e,
                la,
                miss_out[e].la
                ));
      return;
    end
    foreach (miss_out[i]) begin
      if (miss_out[i].la == la)
        cfg.error("mem", $sformatf(
                  "second outstanding read of line 0x%09h (entries %0d and %0d)", la, i, e));
    end
    foreach (wb_out[i]) begin
      if (wb_out[i].la == la)
        cfg.error("mem", $sformatf(
                  {
                    "read of line 0x%09h before the write response of its writeback (victim entry ",
                    "%0d, taken in cycle %0d): the re-miss passed the writeback"
                  },
                  la,
                  i,
                  wb_out[i].t_req
                  ));
    end
    m.la        = la;
    m.t_req     = cfg.cyc;
    m.due       = cfg.cyc + cfg.urange(fill_lat_min, fill_lat_max);
    m.data      = read_image(la);
    m.resp      = err_map.exists(la) ? err_map[la] : gib_pkg::RESP_OKAY;
    miss_out[e] = m;
    n_miss++;
    if (miss_out.size() > max_miss_out) max_miss_out = miss_out.size();
    if (!n_miss_of.exists(la)) n_miss_of[la] = 0;
    n_miss_of[la]++;
    t_miss_of[la] = cfg.cyc;
  endfunction

  function void take_wb(gib_pkg::wb_t f);
    int          e;
    wb_t         w;
    logic [33:0] la;
    la = f.line_addr;
    e  = entry_of(f.vb_id, cfg.victims, "writeback");
    if (cfg.trace) cfg.info("mem", $sformatf("writeback entry %0d line 0x%09h", e, la));
    if (e < 0) return;
    cfg.checks++;
    if (!cfg.in_bank(la))
      cfg.error("mem", $sformatf("writeback of line 0x%09h of another bank", la));
    if (wb_out.exists(e)) begin
      cfg.error("mem", $sformatf(
                {
                  "writeback on victim entry %0d (line 0x%09h) before the write done of its ",
                  "writeback of line 0x%09h"
                },
                e,
                la,
                wb_out[e].la
                ));
      return;
    end
    foreach (wb_out[i]) begin
      if (wb_out[i].la == la)
        cfg.error("mem", $sformatf(
                  "second outstanding writeback of line 0x%09h (entries %0d and %0d)", la, i, e));
    end
    foreach (miss_out[i]) begin
      if (miss_out[i].la == la)
        cfg.error("mem", $sformatf(
                  "writeback of line 0x%09h while a read of it is outstanding (entry %0d)", la, i));
    end
    ref_m.check_wb(la, f.data, f.poison);
    w.la      = la;
    w.t_req   = cfg.cyc;
    w.due     = cfg.cyc + cfg.urange(wbd_lat_min, wbd_lat_max);
    w.data    = f.data;
    wb_out[e] = w;
    n_wb++;
    if (wb_out.size() > max_wb_out) max_wb_out = wb_out.size();
    t_wb_of[la] = cfg.cyc;
  endfunction

  function void drive();
    int cand[$];
    miss_vif.ready <= cfg.chance(miss_ready_pct);
    wb_vif.ready   <= cfg.chance(wb_ready_pct);
    // One fill at most, at least fill_gap cycles after the previous one
    fill_drv = -1;
    if (!hold_fills && cfg.cyc - last_fill >= fill_gap) begin
      foreach (miss_out[i]) if (miss_out[i].due <= cfg.cyc) cand.push_back(i);
    end
    if (cand.size() > 0) begin
      gib_pkg::fill_t f;
      fill_drv  = cand[cfg.rnd()%cand.size()];
      f.mshr_id = 6'((cfg.bank_index << $clog2(cfg.mshrs)) + fill_drv);
      f.resp    = miss_out[fill_drv].resp;
      f.data    = miss_out[fill_drv].data;
      last_fill = cfg.cyc;
      n_fill++;
      if (f.resp != gib_pkg::RESP_OKAY) n_fill_err++;
      t_fill_of[miss_out[fill_drv].la] = cfg.cyc;
      ref_m.fill_seen(miss_out[fill_drv].la, cfg.cyc);
      if (cfg.trace)
        cfg.info(
            "mem", $sformatf(
            "fill entry %0d line 0x%09h resp %s", fill_drv, miss_out[fill_drv].la, f.resp.name()));
      fill_vif.valid <= 1'b1;
      fill_vif.flit  <= f;
    end else begin
      fill_vif.valid <= 1'b0;
      fill_vif.flit  <= '0;
    end
    cand.delete();
    wbd_drv = -1;
    if (!hold_wbd) begin
      foreach (wb_out[i]) if (wb_out[i].due <= cfg.cyc) cand.push_back(i);
    end
    if (cand.size() > 0) begin
      gib_pkg::mem_wr_done_t d;
      wbd_drv = cand[cfg.rnd()%cand.size()];
      d.vb_id = 6'((cfg.bank_index << $clog2(cfg.victims)) + wbd_drv);
      d.resp  = gib_pkg::RESP_OKAY;
      n_wbd++;
      if (cfg.trace)
        cfg.info("mem", $sformatf("write done entry %0d line 0x%09h", wbd_drv, wb_out[wbd_drv].la));
      wbd_vif.valid <= 1'b1;
      wbd_vif.flit  <= d;
    end else begin
      wbd_vif.valid <= 1'b0;
      wbd_vif.flit  <= '0;
    end
  endfunction
endclass
