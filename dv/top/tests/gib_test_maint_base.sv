// gib_test_maint_base: base class of the top-level maintenance tests over APB.
//
// Function: adds to the APB test base the maintenance command of the register map (Register
//   block chapter, Maintenance: MAINT_CMD, MAINT_STATUS, MAINT_FIRST/LAST): a range or a
//   whole-cache command started over APB and polled until DONE (or started and polled apart,
//   so that a test acts while it runs), waiting until the memory has no write outstanding,
//   per-line memory write and read counts of a list of lines, and the expected line data
//   from the reference model.
// Latency, handshakes: APB accesses through the environment's APB interface, one at a time;
//   a command is polled for at most max_polls MAINT_STATUS reads.
class gib_test_maint_base extends gib_test_apb_base;
  localparam logic [11:0] R_MAINT_FIRST_LO = 12'h088;
  localparam logic [11:0] R_MAINT_FIRST_HI = 12'h08C;
  localparam logic [11:0] R_MAINT_LAST_LO = 12'h090;
  localparam logic [11:0] R_MAINT_LAST_HI = 12'h094;
  // MAINT_CMD fields
  localparam logic [31:0] CMD_START = 32'h8000_0000;
  localparam int unsigned OP_CLEAN = 0;
  localparam int unsigned OP_INVAL = 1;
  localparam int unsigned OP_CLEAN_INVAL = 2;
  localparam int unsigned KIND_RANGE = 0;
  localparam int unsigned KIND_ALL = 2;
  // MAINT_STATUS bits
  localparam int unsigned ST_BUSY = 0;
  localparam int unsigned ST_DONE = 1;
  localparam int unsigned ST_ERROR = 2;
  localparam int unsigned ST_WROTE = 3;

  int unsigned max_polls;
  logic [31:0] cmd_flags;  // further MAINT_CMD bits of the next commands (e.g. INCL_LOCKED)

  function new(gib_tb_env env_i, string name_i);
    super.new(env_i, name_i);
    max_polls = 20000;
    cmd_flags = '0;
  endfunction

  // Starts a command (op, kind) over APB and polls MAINT_STATUS until DONE; returns the
  // status read with DONE set (0 when DONE never came)
  task maint_cmd(int unsigned op, int unsigned kind, string what, output logic [31:0] st);
    maint_start(op, kind, what);
    maint_wait(what, st);
  endtask

  // Starts a command (op, kind, with cmd_flags) over APB without waiting for it
  task maint_start(int unsigned op, int unsigned kind, string what);
    logic [31:0] rd;
    bit          err;
    xfer(1'b1, R_MAINT_CMD, CMD_START | cmd_flags | 32'(kind << 4) | 32'(op), 4'hf, rd, err);
    check(!err, $sformatf("%s: start answered PSLVERR", what));
  endtask

  // Polls MAINT_STATUS until DONE, at most max_polls reads; st: the status read with DONE set
  // (0 when DONE never came)
  task maint_wait(string what, output logic [31:0] st);
    logic        [31:0] rd;
    bit                 err;
    int unsigned        n;
    st = 0;
    n  = 0;
    do begin
      xfer(1'b0, R_MAINT_STATUS, '0, 4'h0, rd, err);
      check(!err, $sformatf("%s: MAINT_STATUS read answered PSLVERR", what));
      n++;
    end while (!rd[ST_DONE] && n < max_polls);
    check(rd[ST_DONE], $sformatf("%s: no DONE after %0d status reads (status %08h)", what, n, rd));
    if (!rd[ST_DONE]) return;
    check(!rd[ST_BUSY], $sformatf("%s: BUSY still set with DONE (status %08h)", what, rd));
    st = rd;
    gib_dv_log::info(name, $sformatf("%s: DONE after %0d status reads, status %08h", what, n, rd));
  endtask

  // Range command over the lines holding byte addresses first..last (inclusive)
  task maint_range(int unsigned op, longint first, longint last, string what,
                   output logic [31:0] st);
    wr_ok(R_MAINT_FIRST_LO, first[31:0] & 32'hFFFF_FFC0, what);
    wr_ok(R_MAINT_FIRST_HI, 32'(first[39:32]), what);
    wr_ok(R_MAINT_LAST_LO, last[31:0] & 32'hFFFF_FFC0, what);
    wr_ok(R_MAINT_LAST_HI, 32'(last[39:32]), what);
    maint_cmd(op, KIND_RANGE, what, st);
  endtask

  // Checks ERROR and WROTE of a completed command's status
  function void check_status(logic [31:0] st, bit wrote, string what);
    if (!st[ST_DONE]) return;
    check(!st[ST_ERROR], $sformatf("%s: ERROR set with no uncorrectable word", what));
    check(st[ST_WROTE] == wrote, $sformatf(
          "%s: WROTE = %0d, expected %0d", what, st[ST_WROTE], wrote));
  endfunction

  // Waits until the memory holds no write (AW, W or B) for 400 consecutive cycles
  task mem_settle(string what);
    int unsigned quiet;
    int unsigned n;
    quiet = 0;
    n     = 0;
    while (quiet < 400 && n < 200000) begin
      @(posedge env.ctrl.clk);
      n++;
      if (env.mem.aw_wq.size() == 0 && env.mem.b_pend.size() == 0 && env.mem.b_cur == null) quiet++;
      else quiet = 0;
    end
    check(quiet >= 400, {what, ": memory writes never went quiet"});
  endtask

  function void wr_counts(longint a[$], ref int unsigned c[$]);
    c.delete();
    foreach (a[i]) c.push_back(mem_writes(a[i]));
  endfunction

  function void rd_counts(longint a[$], ref int unsigned c[$]);
    c.delete();
    foreach (a[i]) c.push_back(mem_reads(a[i]));
  endfunction

  // The model's exact value of line a; false when a byte has more than one allowed value
  function bit model_line(longint a, output logic [511:0] v);
    int b;
    v = '0;
    for (int unsigned i = 0; i < 64; i++) begin
      b = env.model.expected_byte(a + i);
      if (b < 0) return 1'b0;
      v[i*8+:8] = 8'(b);
    end
    return 1'b1;
  endfunction

  function logic [511:0] mem_line(longint a);
    logic [511:0] v;
    for (int unsigned i = 0; i < 64; i++) v[i*8+:8] = env.mem.peek(a + i);
    return v;
  endfunction

  // Data of a completed line read burst (INCR from the line start)
  function logic [511:0] txn_line(gib_dv_agents_pkg::gib_axi_txn t);
    logic        [511:0] v;
    int unsigned         bb;
    bb = t.bus_bytes;
    v  = '0;
    for (int unsigned n = 0; n < t.beats(); n++)
    for (int unsigned i = 0; i < bb; i++) v[(n*bb+i)*8+:8] = t.rdata[n][i*8+:8];
    return v;
  endfunction

  // Full-line writes of every line of a, spread over the ports, each waited to completion
  task write_lines(longint a[$], string what);
    foreach (a[i]) one(i % env.np, env.seq.line(1'b1, a[i], 8'(i % 16)), what);
  endtask

  // Line reads of every line of a; returns the read data
  task read_lines(longint a[$], string what, ref logic [511:0] d[$]);
    gib_dv_agents_pkg::gib_axi_txn t;
    d.delete();
    foreach (a[i]) begin
      t = env.seq.line(1'b0, a[i], 8'(i % 16));
      one(i % env.np, t, what);
      d.push_back(txn_line(t));
    end
  endtask
endclass
