// gib_bank_tb_env: environment of the bank testbench: the stand-ins, the reference and the
//   observer, stepped once per rising edge.
//
// Function: step() first samples every interface for the cycle that ended (crossbar credits,
//   responses, memory side, observer), then advances the cycle count and drives the next cycle
//   (flit, readies, fill, write done, now). While reset is low every output is idle. The
//   configuration registers start at their reset values (all partitions may use every way, every
//   way enabled) and a test may change them; maintenance requests are idle unless a test sets
//   maint_valid with maint_req: the request is held until the bank takes it (maint_valid then
//   clears) and each done is counted with its status; retention is off and every way powered.
//   A reset in the middle of a test (reset_traffic, at its first cycle) loses everything in
//   flight: requests not answered are forgotten and their tags freed, memory completes the
//   writebacks it took and forgets its reads, and every line of the reference reads as the
//   memory image from then on (the cache loses its contents, dirty lines included).
// Timing: called from an always block on the rising edge; drives with non-blocking assignments.
class gib_bank_tb_env;
  gib_bank_tb_cfg cfg;
  gib_bank_tb_ref ref_m;
  gib_bank_tb_xbar xbar;
  gib_bank_tb_sink sink;
  gib_bank_tb_mem mem;
  gib_bank_tb_mon mon;
  virtual gib_bank_tb_if tb_vif;
  virtual gib_cfg_if cfg_vif;
  virtual gib_maint_if maint_vif;
  virtual gib_pwr_bank_if pwr_vif;
  bit was_reset;
  bit maint_valid;  // maintenance request driven by a test, cleared when the bank takes it
  int unsigned n_maint_taken;
  int unsigned n_maint_done;
  gib_pkg::maint_done_t maint_done;  // status of the latest done
  longint t_maint_done;
  gib_pkg::maint_req_t maint_req;
  gib_pkg::cfg_regs_t regs;  // configuration registers driven into the bank
  int unsigned n_resets;  // resets in the middle of the test

  function new(gib_bank_tb_cfg c, virtual gib_bank_tb_if tv, virtual gib_bank_req_if rq,
               virtual gib_rd_ret_if rd, virtual gib_wr_done_if wd, virtual gib_miss_req_if ms,
               virtual gib_fill_if fl, virtual gib_wb_if wb, virtual gib_mem_wr_done_if wbd,
               virtual gib_pf_event_if pf, virtual gib_err_if er, virtual gib_perf_if pe,
               virtual gib_pwr_bank_if pw, virtual gib_cfg_if cf, virtual gib_maint_if mt);
    cfg           = c;
    tb_vif        = tv;
    cfg_vif       = cf;
    maint_vif     = mt;
    pwr_vif       = pw;
    ref_m         = new(cfg);
    xbar          = new(cfg, ref_m, rq);
    sink          = new(cfg, ref_m, xbar, rd, wd);
    mem           = new(cfg, ref_m, ms, fl, wb, wbd);
    mon           = new(cfg, mem, pf, er, pe, pw, tv);
    was_reset     = 1'b1;
    maint_valid   = 1'b0;
    n_resets      = 0;
    maint_req     = '0;
    n_maint_taken = 0;
    n_maint_done  = 0;
    maint_done    = '0;
    t_maint_done  = -1;
    set_cfg_defaults();
  endfunction

  function void set_cfg_defaults();
    gib_pkg::cfg_regs_t r;
    r                    = '0;
    r.part_way_mask      = '1;
    r.port_weight        = '0;
    r.pf_enable          = 1'b1;
    r.pf_mru_thresh      = 8'd204;
    r.pf_lru_thresh      = 8'd51;
    r.pf_acc_lru_thresh  = 8'd179;
    r.pf_acc_stop_thresh = 8'd64;
    r.pf_epoch           = 16'd10000;
    r.cg_enable          = 1'b1;
    r.cg_idle_cycles     = 8'd8;
    r.ret_enable         = 1'b0;
    r.ret_idle_cycles    = 16'd4096;
    r.ret_wake_cycles    = 8'd16;
    r.way_enable         = 16'((32'h1 << cfg.ways) - 1);
    regs                 = r;
    cfg_vif.regs <= r;
  endfunction

  // Drive the configuration registers as a test has changed them in regs (from the next cycle)
  function void set_regs();
    cfg_vif.regs <= regs;
  endfunction

  // Maintenance handshake and done of the cycle that ended
  function void sample_maint();
    if (maint_vif.req_valid === 1'b1 && maint_vif.req_ready === 1'b1) begin
      maint_valid = 1'b0;
      n_maint_taken++;
    end
    if (maint_vif.done_valid === 1'b1) begin
      cfg.checks++;
      if (n_maint_done >= n_maint_taken)
        cfg.error("env", "maintenance done without an operation taken and not yet done");
      n_maint_done++;
      maint_done   = maint_vif.done;
      t_maint_done = cfg.cyc;
    end else if (maint_vif.done_valid !== 1'b0) begin
      cfg.error("env", "maint_i.done_valid is unknown");
    end
  endfunction

  function void reset_traffic();
    gib_bank_tb_req keep[$];
    foreach (xbar.rd_out[t]) xbar.rfree.push_back(t);
    foreach (xbar.wr_out[t]) xbar.wfree.push_back(t);
    xbar.rd_out.delete();
    xbar.wr_out.delete();
    xbar.q.delete();
    xbar.pq.delete();
    foreach (xbar.sent_log[i]) if (xbar.sent_log[i].done()) keep.push_back(xbar.sent_log[i]);
    xbar.sent_log = keep;
    sink.half0    = null;
    mem.reset_traffic();
    mon.clear();
    foreach (ref_m.lines[la]) ref_m.dropped(la, mem.read_image(la), cfg.cyc);
    maint_valid = 1'b0;
    n_resets++;
  endfunction

  function void step();
    bit rst;
    rst = (tb_vif.rst_n !== 1'b1);
    if (rst && !was_reset) reset_traffic();
    if (!rst && !was_reset) begin
      xbar.sample();
      sink.sample();
      mem.sample();
      mon.sample();
      sample_maint();
    end
    cfg.cyc++;
    tb_vif.now           <= 16'(cfg.cyc);
    maint_vif.req_valid  <= maint_valid && !rst;
    maint_vif.req        <= maint_req;
    pwr_vif.retain       <= 1'b0;
    pwr_vif.way_power_en <= '1;
    if (rst) begin
      xbar.drive_idle();
      sink.drive_idle();
      mem.drive_idle();
      xbar.reset();
      was_reset = 1'b1;
      return;
    end
    was_reset = 1'b0;
    xbar.drive();
    sink.drive();
    mem.drive();
  endfunction

  // Nothing waits to be sent or answered, and memory holds nothing of the bank
  function bit quiet();
    return xbar.empty() && xbar.outstanding() == 0 && mem.idle() && sink.half0 == null;
  endfunction
endclass
