// gib_axi_cov: functional coverage of AXI bursts, sampled by the agents.
//
// Function: one covergroup per sampled burst over what the testbench itself sees: operation,
//   burst type, length, size, port, home bank of the first line (the specification's bank
//   hash), response code (worst of the burst), aligned start, lines touched, the read-allocate
//   hint ARCACHE[2], partial write strobes, AxUSER partition and no-prefetch bits; and for the
//   memory slave its latency in buckets. Nothing is inferred
//   from timing of the design under test. Read coverage from the coverage database
//   (--coverage-user); get_coverage() is not supported by the simulator.
// Latency, handshakes: none.
class gib_axi_cov;
  gib_pkg::cfg_t cfg;

  covergroup cg_burst with function sample (
      bit is_write,
      int unsigned burst,
      int unsigned len,
      int unsigned size,
      int unsigned port,
      int unsigned bank,
      int unsigned resp,
      bit aligned,
      int unsigned lines,
      bit alloc,
      bit partial,
      int unsigned part,
      bit no_pf
  );
    cp_op: coverpoint is_write {bins rd = {0}; bins wr = {1};}
    cp_burst: coverpoint burst {bins fixed = {0}; bins incr = {1}; bins wrap = {2};}
    cp_len: coverpoint len {
      bins one = {0};
      bins two = {1};
      bins four = {3};
      bins eight = {7};
      bins sixteen = {15};
      bins mid = {[2 : 14]};
      bins long_ = {[16 : 255]};
    }
    cp_size: coverpoint size {bins sz[] = {[0 : 4]};}
    cp_port: coverpoint port {bins p[] = {[0 : 5]};}
    cp_bank: coverpoint bank {bins b[] = {[0 : 3]};}
    cp_resp: coverpoint resp {
      bins okay = {0}; bins exokay = {1}; bins slverr = {2}; bins decerr = {3};
    }
    cp_aligned: coverpoint aligned {bins unaligned = {0}; bins aligned_ = {1};}
    cp_lines: coverpoint lines {
      bins one = {1}; bins two = {2}; bins three_four = {[3 : 4]}; bins more = {[5 : $]};
    }
    cp_alloc: coverpoint alloc {bins no_alloc = {0}; bins alloc_ = {1};}
    cp_partial: coverpoint partial {bins full = {0}; bins partial_ = {1};}
    cp_part: coverpoint part {bins p[] = {[0 : 7]};}
    cp_no_pf: coverpoint no_pf {bins clear = {0}; bins set = {1};}
    x_op_burst: cross cp_op, cp_burst;
    x_op_size: cross cp_op, cp_size;
    x_op_lines: cross cp_op, cp_lines;
    x_op_resp: cross cp_op, cp_resp;
    x_burst_len: cross cp_burst, cp_len;
    x_burst_aligned: cross cp_burst, cp_aligned;
  endgroup

  covergroup cg_mem with function sample (bit is_write, int unsigned lat, int unsigned resp);
    cp_op: coverpoint is_write {bins rd = {0}; bins wr = {1};}
    cp_lat: coverpoint lat {
      bins l_0_15 = {[0 : 15]};
      bins l_16_63 = {[16 : 63]};
      bins l_64_149 = {[64 : 149]};
      bins l_150_199 = {[150 : 199]};
      bins l_200_up = {[200 : $]};
    }
    cp_resp: coverpoint resp {bins okay = {0}; bins slverr = {2}; bins decerr = {3};}
    x_op_resp: cross cp_op, cp_resp;
  endgroup

  function new(gib_pkg::cfg_t c);
    cfg      = c;
    cg_burst = new();
    cg_mem   = new();
  endfunction

  function void sample_burst(gib_axi_txn t, int unsigned resp);
    int unsigned bank;
    int unsigned lines;
    bit          partial;
    bank    = int'(gib_pkg::bank_of(cfg, t.addr[39:6]));
    lines   = int'((t.hi_addr() >> 6) - (t.lo_addr() >> 6)) + 1;
    // a write is partial when a beat leaves an active lane unstrobed
    partial = 1'b0;
    if (t.is_write) begin
      for (int unsigned n = 0; n < t.beats(); n++) begin
        for (int unsigned l = t.lane_lo(n); l <= t.lane_hi(n); l++) begin
          if (!t.wstrb[n][l]) partial = 1'b1;
        end
      end
    end
    cg_burst.sample(t.is_write, t.burst, t.len, t.size, t.port, bank, resp,
                    longint'(t.addr) == t.aligned_addr(), lines, t.cache[2], partial,
                    int'(t.user[14:12]), t.user[15]);
  endfunction

  function void sample_mem(gib_axi_txn t, int unsigned lat, int unsigned resp);
    cg_mem.sample(t.is_write, lat, resp);
  endfunction
endclass
