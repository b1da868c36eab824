// gib_req_xbar_tb_pf: prefetch request source standing in for the prefetcher's queue.
//
// Function: presents one gib_pkg::pf_req_t at a time on gib_pf_req_if (valid/ready), held
//   stable until taken, as the prefetcher's queue does: a prefetch for a bank that ports keep
//   busy blocks the ones behind it. Knobs: enable, issue_pct, bank (target bank or -1 for a
//   random bank), avoid (with bank -1: a bank never drawn, or -1 for none).
// Timing: step() once per rising edge with the ready sampled before it.
class gib_req_xbar_tb_pf;
  gib_pkg::cfg_t cfg;
  bit enable;
  int unsigned issue_pct;
  int bank;
  int avoid;
  bit valid;
  gib_pkg::pf_req_t req;

  function new(gib_pkg::cfg_t cfg_i);
    cfg       = cfg_i;
    enable    = 1'b0;
    issue_pct = 50;
    bank      = -1;
    avoid     = -1;
    valid     = 1'b0;
    req       = '0;
  endfunction

  function void clear();
    valid = 1'b0;
  endfunction

  function void step(bit taken);
    int unsigned b;
    if (valid && taken) valid = 1'b0;
    if (!valid && enable && gib_xbar_tb_rand::chance(issue_pct)) begin
      b = (bank < 0) ? $urandom_range(cfg.num_banks - 1) : bank;
      // Draw again while the bank is the avoided one (there are always two banks or more)
      while (bank < 0 && avoid >= 0 && cfg.num_banks > 1 && b == avoid) begin
        b = $urandom_range(cfg.num_banks - 1);
      end
      req.line_addr = gib_xbar_tb_rand::line_in_bank(cfg, b);
      req.partition = gib_pkg::PART_IDX_W'($urandom());
      req.insert    = gib_pkg::insert_e'($urandom_range(1));
      valid         = 1'b1;
    end
  endfunction

  // The bank flit the specification requires for this prefetch (Prefetch request section)
  static function gib_pkg::line_req_t expected_flit(gib_pkg::pf_req_t r);
    gib_pkg::line_req_t f;
    f             = '0;
    f.op          = gib_pkg::OP_PREFETCH;
    f.line_addr   = r.line_addr;
    f.partition   = r.partition;
    f.insert      = r.insert;
    f.no_prefetch = 1'b1;
    f.read_alloc  = 1'b1;
    f.byte_first  = '0;
    f.byte_last   = 6'd63;
    return f;
  endfunction
endclass
