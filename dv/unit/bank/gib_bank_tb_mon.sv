// gib_bank_tb_mon: observer of the bank's prefetch events, error events, performance pulses,
//   power status and victim-buffer high water.
//
// Function: logs every prefetch event (kind, line, times) for the tests to query and checks its
//   kind and bank; counts each performance pulse; fails on any error event, since the testbench
//   injects no ECC or tag error and memory errors are the memory interface's to log (Errors,
//   error detail rules: memory errors are logged with the line address of the memory
//   interface's ledger); checks that vb_high_water is high while the writebacks that memory
//   holds alone reach CFG.victim_high_water, and that idle is low while memory holds a read or
//   a writeback of the bank.
// Timing: sample() reads the cycle that ended, after the memory stand-in's sample.
class gib_bank_tb_mon;
  typedef struct {
    gib_pkg::pf_event_t ev;
    longint             t;
  } pfe_t;

  virtual gib_pf_event_if pf_vif;
  virtual gib_err_if err_vif;
  virtual gib_perf_if perf_vif;
  virtual gib_pwr_bank_if pwr_vif;
  virtual gib_bank_tb_if tb_vif;
  gib_bank_tb_cfg cfg;
  gib_bank_tb_mem mem;
  pfe_t pfe[$];
  gib_pkg::err_event_t errs[$];
  bit allow_err;  // a test that expects error events checks them itself
  longint n_hit;
  longint n_miss;
  longint n_fill;
  longint n_wb;
  longint n_pf_drop;
  longint fill_lat[$];
  longint t_pf_drop[$];
  longint t_hit[$];

  function new(gib_bank_tb_cfg c, gib_bank_tb_mem m, virtual gib_pf_event_if pv,
               virtual gib_err_if ev, virtual gib_perf_if fv, virtual gib_pwr_bank_if wv,
               virtual gib_bank_tb_if tv);
    cfg       = c;
    mem       = m;
    pf_vif    = pv;
    err_vif   = ev;
    perf_vif  = fv;
    pwr_vif   = wv;
    tb_vif    = tv;
    allow_err = 1'b0;
    clear();
  endfunction

  function void clear();
    pfe.delete();
    errs.delete();
    fill_lat.delete();
    t_pf_drop.delete();
    t_hit.delete();
    n_hit     = 0;
    n_miss    = 0;
    n_fill    = 0;
    n_wb      = 0;
    n_pf_drop = 0;
  endfunction

  function int unsigned n_pfe(gib_pkg::pf_event_e kind, logic [33:0] la);
    int unsigned n;
    n = 0;
    foreach (pfe[i]) if (pfe[i].ev.kind == kind && pfe[i].ev.line_addr == la) n++;
    return n;
  endfunction

  function void sample ();
    gib_pkg::bank_perf_t p;
    if (pf_vif.valid === 1'b1) begin
      pfe_t e;
      e.ev = pf_vif.flit;
      e.t  = cfg.cyc;
      pfe.push_back(e);
      cfg.checks++;
      if (int'(e.ev.kind) > int'(gib_pkg::PFE_PF_USELESS))
        cfg.error("mon", $sformatf("prefetch event of undefined kind %0d", e.ev.kind));
      else if (!cfg.in_bank(e.ev.line_addr))
        cfg.error(
            "mon", $sformatf(
            "prefetch event %s for line 0x%09h of another bank", e.ev.kind.name(), e.ev.line_addr));
      if (cfg.trace)
        cfg.info("mon", $sformatf(
                 "pf event %s line 0x%09h lat %0d", e.ev.kind.name(), e.ev.line_addr, e.ev.latency
                 ));
    end else if (pf_vif.valid !== 1'b0) cfg.error("mon", "pf_event_o.valid is unknown");
    if (err_vif.valid === 1'b1) begin
      errs.push_back(err_vif.flit);
      if (!allow_err) begin
        string msg;
        msg = $sformatf(
            "error event %s line 0x%09h way %0d word %0d syndrome 0x%02h from the bank",
            err_vif.flit.kind.name(),
            err_vif.flit.line_addr,
            err_vif.flit.way,
            err_vif.flit.word,
            err_vif.flit.syndrome
        );
        msg = {msg, "; no ECC or tag error was injected, and memory errors are logged by the "};
        cfg.error_once("error event from the bank", "mon", {msg, "memory interface"});
      end
    end else if (err_vif.valid !== 1'b0) cfg.error("mon", "err_o.valid is unknown");
    p = perf_vif.ev;
    if ($isunknown({p.hit, p.miss, p.fill, p.writeback, p.pf_dropped}))
      cfg.error("mon", "a performance pulse is unknown");
    if (p.hit === 1'b1) begin
      n_hit++;
      t_hit.push_back(cfg.cyc);
    end
    if (p.miss === 1'b1) n_miss++;
    if (p.fill === 1'b1) begin
      n_fill++;
      fill_lat.push_back(longint'(p.fill_latency));
    end
    if (p.writeback === 1'b1) n_wb++;
    if (p.pf_dropped === 1'b1) begin
      n_pf_drop++;
      t_pf_drop.push_back(cfg.cyc);
    end
    // Power status and high water, against what memory holds (a lower bound of the bank's
    // occupancy; the outputs are registered, so two cycles of the bound are required)
    if ($isunknown({pwr_vif.idle, pwr_vif.clean, pwr_vif.init_busy, tb_vif.vb_high_water}))
      cfg.error("mon", "idle, clean, init_busy or vb_high_water is unknown");
    cfg.checks++;
    if (mem.wb_out_prev >= cfg.high_water && mem.wb_out_cur >= cfg.high_water &&
        tb_vif.vb_high_water !== 1'b1)
      cfg.error("mon", $sformatf(
                "vb_high_water low while memory holds %0d writebacks of the bank (high water %0d)",
                mem.wb_out_cur,
                cfg.high_water
                ));
    if ((mem.wb_out_prev + mem.miss_out_prev) > 0 && (mem.wb_out_cur + mem.miss_out_cur) > 0 &&
        pwr_vif.idle === 1'b1)
      cfg.error("mon", $sformatf(
                "pwr.idle high while memory holds %0d reads and %0d writebacks of the bank",
                mem.miss_out_cur,
                mem.wb_out_cur
                ));
  endfunction
endclass
