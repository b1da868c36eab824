// gib_mem_tb_bank: stand-in for one bank's MSHR file and victim buffer.
//
// Function: issues miss requests (valid/ready, held stable until taken) for idle MSHRs, one
//   outstanding read per MSHR: an MSHR is sent again only after its fill. Issues writebacks
//   (random line, data and poison) for idle victim entries; an entry stays busy until its write
//   done. vb_high_water follows the victim occupancy (at or above CFG.victim_high_water) unless a
//   test forces it. Fills and write dones are handed to the scoreboard, which checks them.
//   Knobs: miss_pct, wb_pct (chance of presenting a new request in a free cycle), hw_force
//   (-1 follow occupancy, 0 or 1 forced).
// Timing: step() once per rising edge with the cycle's samples; the fields miss_valid, miss,
//   wb_valid, wb and high_water are the values to drive for the next cycle.
class gib_mem_tb_bank;
  gib_pkg::cfg_t cfg;
  gib_mem_tb_sb sb;
  int unsigned idx;
  int unsigned miss_pct;
  int unsigned wb_pct;
  int hw_force;
  bit mshr_busy[gib_pkg::MAX_MSHRS];
  bit vb_busy[gib_pkg::MAX_VICTIMS];
  bit miss_valid;
  gib_pkg::miss_req_t miss;
  bit wb_valid;
  gib_pkg::wb_t wb;
  bit high_water;

  function new(gib_pkg::cfg_t cfg_i, gib_mem_tb_sb sb_i, int unsigned idx_i);
    cfg        = cfg_i;
    sb         = sb_i;
    idx        = idx_i;
    miss_pct   = 0;
    wb_pct     = 0;
    hw_force   = -1;
    miss_valid = 1'b0;
    wb_valid   = 1'b0;
    high_water = 1'b0;
    foreach (mshr_busy[i]) mshr_busy[i] = 1'b0;
    foreach (vb_busy[i]) vb_busy[i] = 1'b0;
  endfunction

  // Reset with the memory interface: MSHRs and victim entries free, nothing presented
  function void reset();
    foreach (mshr_busy[i]) mshr_busy[i] = 1'b0;
    foreach (vb_busy[i]) vb_busy[i] = 1'b0;
    miss_valid = 1'b0;
    wb_valid   = 1'b0;
    high_water = 1'b0;
  endfunction

  function bit idle();
    for (int unsigned i = 0; i < cfg.mshrs_per_bank; i++) if (mshr_busy[i]) return 1'b0;
    for (int unsigned i = 0; i < cfg.victims_per_bank; i++) if (vb_busy[i]) return 1'b0;
    return 1'b1;
  endfunction

  function int unsigned vb_count();
    int unsigned n;
    n = 0;
    for (int unsigned i = 0; i < cfg.victims_per_bank; i++) n += vb_busy[i];
    return n;
  endfunction

  function int pick(bit busy[], int unsigned n);
    int unsigned start;
    start = $urandom_range(n - 1);
    for (int unsigned k = 0; k < n; k++) begin
      if (!busy[(start+k)%n]) return (start + k) % n;
    end
    return -1;
  endfunction

  function logic [gib_pkg::LINE_ADDR_W-1:0] random_line();
    logic [gib_pkg::LINE_ADDR_W-1:0] la;
    logic [ gib_pkg::BANK_IDX_W-1:0] cur;
    la  = {$urandom(), $urandom()};
    cur = gib_pkg::bank_of(cfg, la);
    for (int unsigned i = 0; i < gib_pkg::cfg_bank_bits(cfg); i++) la[i] = la[i] ^ cur[i] ^ idx[i];
    return la;
  endfunction

  function void step(longint now, bit miss_ready, bit fill_valid, gib_pkg::fill_t fill,
                     bit wb_ready, bit done_valid, gib_pkg::mem_wr_done_t done);
    int e;
    bit mbusy[];
    bit vbusy[];
    if (miss_valid && miss_ready) begin
      sb.miss_taken(now, idx, miss);
      miss_valid = 1'b0;
    end
    if (wb_valid && wb_ready) begin
      sb.wb_taken(now, idx, wb);
      wb_valid = 1'b0;
    end
    if (fill_valid) begin
      if (sb.fill_seen(now, idx, fill)) mshr_busy[fill.mshr_id%cfg.mshrs_per_bank] = 1'b0;
    end
    if (done_valid) begin
      if (sb.done_seen(now, idx, done)) vb_busy[done.vb_id%cfg.victims_per_bank] = 1'b0;
    end
    if (!miss_valid && miss_pct != 0 && $urandom_range(99) < miss_pct) begin
      mbusy = new[cfg.mshrs_per_bank];
      foreach (mbusy[i]) mbusy[i] = mshr_busy[i];
      e = pick(mbusy, cfg.mshrs_per_bank);
      if (e >= 0) begin
        mshr_busy[e]   = 1'b1;
        miss.mshr_id   = gib_pkg::MID_W'(idx * cfg.mshrs_per_bank + e);
        miss.line_addr = random_line();
        miss_valid     = 1'b1;
      end
    end
    if (!wb_valid && wb_pct != 0 && $urandom_range(99) < wb_pct) begin
      vbusy = new[cfg.victims_per_bank];
      foreach (vbusy[i]) vbusy[i] = vb_busy[i];
      e = pick(vbusy, cfg.victims_per_bank);
      if (e >= 0) begin
        vb_busy[e]   = 1'b1;
        wb.vb_id     = gib_pkg::MID_W'(idx * cfg.victims_per_bank + e);
        wb.line_addr = random_line();
        for (int unsigned i = 0; i < gib_pkg::LINE_BITS; i += 32) wb.data[i+:32] = $urandom();
        wb.poison = ($urandom_range(3) == 0) ? gib_pkg::WORDS_PER_LINE'($urandom()) : '0;
        wb_valid  = 1'b1;
        sb.wb_presented(now, idx, wb);
      end
    end
    if (hw_force < 0) high_water = vb_count() >= cfg.victim_high_water;
    else high_water = hw_force[0];
  endfunction
endclass
