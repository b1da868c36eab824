// gib_test_maint_ops: base class of the top-level tests of set-and-way, whole-cache and way
//   maintenance, and of the maintenance races.
//
// Function: adds to the maintenance test base: the set-and-way, way shutdown and way power-up
//   commands (Register block chapter, MAINT_SETWAY, MAINT_CMD KIND 1, 3, 4) and the way power
//   status (WAY_POWER); continuous random traffic on the traffic ports (every port but the
//   last) in partition TPART, optionally read only, until stopped; directed full-line accesses
//   on the last port in partition DPART with the no-prefetch hint; directed line addresses of a
//   chosen bank and set far from the traffic's windows; waiting until a line has been written
//   to memory a given number of times. With TPART's way mask excluding way D and DPART's mask
//   holding only D (partition-masked victim selection, Bank chapter, Victim select), way D of
//   a set holds exactly the directed line written to that set, which the tests act on and
//   check through the memory image, the reference model and later reads.
// Latency, handshakes: APB accesses one at a time; traffic keeps at most four bursts queued
//   per traffic port.
class gib_test_maint_ops extends gib_test_maint_base;
  localparam logic [11:0] R_MAINT_SETWAY = 12'h098;
  localparam logic [11:0] R_WAY_POWER = 12'h0A0;
  localparam int unsigned KIND_SETWAY = 1;
  localparam int unsigned KIND_WAY_SHUT = 3;
  localparam int unsigned KIND_WAY_UP = 4;
  localparam int unsigned TPART = 0;  // partition of the random traffic
  localparam int unsigned DPART = 1;  // partition of the directed accesses
  localparam int unsigned DPC = 12'h5a5;  // PC hash of the directed accesses
  localparam longint DTAG = 64'h2000;  // first tag of the directed lines

  int unsigned dport;  // port of the directed accesses
  int unsigned n_tports;  // traffic ports: 0 to n_tports - 1
  longint      priv_span;  // bytes of each traffic port's private window
  bit          trf_run;
  bit          trf_stop;
  bit          trf_wr;
  longint      trf_bursts;

  function new(gib_tb_env env_i, string name_i);
    super.new(env_i, name_i);
    dport      = env.np - 1;
    n_tports   = (env.np > 1) ? env.np - 1 : 1;
    priv_span  = 32768;
    trf_run    = 1'b0;
    trf_stop   = 1'b0;
    trf_wr     = 1'b1;
    trf_bursts = 0;
  endfunction

  function logic [15:0] all_ways();
    return 16'((32'd1 << env.cfg.num_ways) - 1);
  endfunction

  // ---- commands ------------------------------------------------------------------------
  task set_setway(int unsigned bank, int unsigned set, int unsigned way, string what);
    wr_ok(R_MAINT_SETWAY, (32'(bank) << 24) | (32'(way) << 16) | 32'(set), what);
  endtask

  task maint_setway(int unsigned op, int unsigned bank, int unsigned set, int unsigned way,
                    string what, output logic [31:0] st);
    set_setway(bank, set, way, what);
    maint_cmd(op, KIND_SETWAY, what, st);
  endtask

  // Way shutdown (KIND 3) or power-up (KIND 4) of way w
  task way_cmd(int unsigned kind, int unsigned w, string what, output logic [31:0] st);
    set_setway(0, 0, w, what);
    maint_cmd(OP_CLEAN, kind, what, st);
  endtask

  // WAY_POWER: WAY_OFF and WAY_PWR
  task way_power(output logic [15:0] off, output logic [15:0] pwr);
    logic [31:0] rd;
    reg_rd(R_WAY_POWER, rd);
    off = rd[15:0];
    pwr = rd[31:16];
  endtask

  // The power rule (Power and quiesce controller chapter, Way power): a way whose enable is
  // set or which is not off is powered. A way may read unpowered only while it is off with its
  // enable clear (today's top ties every way's power on, which the rule allows).
  task check_way_power(logic [15:0] en, logic [15:0] exp_off, string what);
    logic [15:0] off;
    logic [15:0] pwr;
    way_power(off, pwr);
    check(off == (exp_off & all_ways()), $sformatf(
          "%s: WAY_OFF reads %04h, expected %04h", what, off, exp_off & all_ways()));
    check((pwr & ~all_ways()) == 0, $sformatf("%s: WAY_PWR %04h beyond the ways", what, pwr));
    check(((en | ~off) & all_ways() & ~pwr) == 0, $sformatf(
          "%s: WAY_PWR %04h, but ways %04h are enabled or not off",
          what,
          pwr,
          (en | ~off) & all_ways()
          ));
    gib_dv_log::info(name, $sformatf("%s: WAY_OFF %04h WAY_PWR %04h", what, off, pwr));
  endtask

  // ---- traffic -------------------------------------------------------------------------
  // A random legal burst for traffic port p: the shared hot page, the port's private window
  // (priv_span bytes) and the conflict lines, in partition TPART
  function gib_dv_agents_pkg::gib_axi_txn trf_txn(int unsigned p, bit allow_write);
    gib_dv_agents_pkg::gib_axi_txn t;
    t             = rand_txn(p, allow_write, priv_span);
    t.user[14:12] = 3'(TPART);
    return t;
  endfunction

  // Starts traffic on the traffic ports until stop_traffic(); writes only if wr
  task start_traffic(bit wr);
    trf_wr   = wr;
    trf_stop = 1'b0;
    trf_run  = 1'b1;
    fork
      begin
        while (!trf_stop) begin
          for (int unsigned p = 0; p < n_tports; p++) begin
            if (env.masters[p].rd_q.size() + env.masters[p].wr_q.size() < 4) begin
              env.masters[p].issue(trf_txn(p, trf_wr));
              trf_bursts++;
            end
          end
          env.cycles(1);
        end
        trf_run = 1'b0;
      end
    join_none
  endtask

  task stop_traffic(string what);
    trf_stop = 1'b1;
    wait (!trf_run);
    for (int unsigned p = 0; p < n_tports; p++) begin
      env.masters[p].wait_idle(400000, ok_flag);
      check(ok_flag, $sformatf("%s: traffic port %0d not idle", what, p));
    end
  endtask

  // ---- directed accesses ---------------------------------------------------------------
  function longint dline(int unsigned bank, int unsigned set, int unsigned k);
    return env.line_addr(bank, set, DTAG + longint'(k));
  endfunction

  function gib_dv_agents_pkg::gib_axi_txn dtxn(bit wr, longint a);
    gib_dv_agents_pkg::gib_axi_txn t;
    t      = env.seq.line(wr, a, 8'h7);
    t.user = user_of(DPC, DPART, 1'b1);
    return t;
  endfunction

  task dwrite(longint a, string what);
    one(dport, dtxn(1'b1, a), what);
  endtask

  // Read of line a on the directed port; its data, and whether it read memory
  task dread(longint a, string what, output logic [511:0] d, output bit missed);
    gib_dv_agents_pkg::gib_axi_txn t;
    int unsigned                   r0;
    r0 = mem_reads(a);
    t  = dtxn(1'b0, a);
    one(dport, t, what);
    d      = txn_line(t);
    missed = mem_reads(a) != r0;
  endtask

  // Read of line a that must hit (no memory read) or miss (exactly one)
  task dread_expect(longint a, bit miss, string what);
    logic                          [511:0] d;
    int unsigned                           r0;
    gib_dv_agents_pkg::gib_axi_txn         t;
    r0 = mem_reads(a);
    t  = dtxn(1'b0, a);
    one(dport, t, what);
    check(mem_reads(a) - r0 == (miss ? 1 : 0), $sformatf(
          "%s: read of line %010h made %0d memory reads, expected %0d (%s)",
          what,
          a,
          mem_reads(
              a
          ) - r0,
          miss ? 1 : 0,
          miss ? "not in the cache" : "a hit"
          ));
  endtask

  // Waits until line a has been written to memory n times in all, with no write of it
  // outstanding
  task wait_writes(longint a, int unsigned n, string what);
    int unsigned k;
    k = 0;
    while ((mem_writes(
        a
    ) < n || env.mem.wr_line_busy.exists(
        a >> 6
    ) && env.mem.wr_line_busy[a>>6] != 0) && k < 20000) begin
      env.cycles(1);
      k++;
    end
    check(mem_writes(a) == n, $sformatf(
          "%s: line %010h written to memory %0d times, expected %0d", what, a, mem_writes(a), n));
  endtask

  // Memory holds the model's value of line a
  function void check_mem_line(longint a, string what);
    logic [511:0] v;
    if (!model_line(a, v)) check(1'b0, $sformatf("%s: model ambiguous on line %010h", what, a));
    else
      check(mem_line(a) == v, $sformatf(
            "%s: memory line %010h does not hold the last data written", what, a));
  endfunction

  // The latest install of line a (probe) was in bank b, way w
  function void check_install(longint a, int unsigned w, string what);
    longint l;
    l = a >> 6;
    if (!gib_tb_maint_obs::inst_way.exists(l)) begin
      check(1'b0, $sformatf("%s: line %010h never installed", what, a));
      return;
    end
    check(gib_tb_maint_obs::inst_way[l] == w && gib_tb_maint_obs::inst_bank[l] == env.bank_of_addr(a
          ), $sformatf(
          "%s: line %010h installed in bank %0d way %0d, expected bank %0d way %0d",
          what,
          a,
          gib_tb_maint_obs::inst_bank[l],
          gib_tb_maint_obs::inst_way[l],
          env.bank_of_addr(
              a
          ),
          w
          ));
  endfunction

  function void check_no_violation(string what);
    check(gib_tb_maint_obs::viol == 0, $sformatf(
          "%s: %0d way shutdown rule violations, first: %s",
          what,
          gib_tb_maint_obs::viol,
          gib_tb_maint_obs::viol_first
          ));
  endfunction
endclass
