// gib_test_apb_base: base class of the top-level register block tests over APB.
//
// Function: adds to the prefetch test base (register access, snapshot, prefetch monitor) an
//   APB4 transfer with a chosen PSTRB, checked accesses that expect a value or PSLVERR, the
//   error log, interrupt, Q_POLICY and PWR_STATUS offsets of the register map (Register block
//   chapter), the quiesce policy (Q_POLICY.CLEAN_FIRST, applied by CFG_APPLY), and waiting for
//   the irq pin in pclk cycles.
// Latency, handshakes: APB accesses through the environment's APB interface, one at a time.
class gib_test_apb_base extends gib_test_pf_base;
  localparam logic [11:0] R_MAINT_CMD = 12'h080;
  localparam logic [11:0] R_MAINT_STATUS = 12'h084;
  localparam logic [11:0] R_IRQ_RAW = 12'h0C0;
  localparam logic [11:0] R_IRQ_STATUS = 12'h0C4;
  localparam logic [11:0] R_IRQ_ENABLE = 12'h0C8;
  localparam logic [11:0] R_ERR_CLEAR = 12'h0E0;
  localparam logic [11:0] R_ERR_INFO0 = 12'h100;
  localparam logic [11:0] R_PORT_WEIGHT = 12'h044;
  localparam logic [11:0] R_Q_POLICY = 12'h05C;
  localparam logic [11:0] R_PWR_STATUS = 12'h0A4;
  localparam int unsigned PWR_CLEAN_LSB = 16;  // PWR_STATUS.CLEAN: bit 16 + b, bank b clean
  localparam logic [31:0] IRQ_ENABLE_RESET = 32'h0000_00AE;
  // Error kinds (gib_pkg::err_kind_e)
  localparam int unsigned K_ECC_CORR = 0;
  localparam int unsigned K_ECC_UNCORR = 1;
  localparam int unsigned K_MEM_READ = 4;
  localparam int unsigned K_MEM_WRITE = 5;
  localparam int unsigned C_WRITEBACKS = 3;
  localparam int unsigned C_FILL_LAT_SUM = 4;
  localparam int unsigned C_FILL_LAT_CNT = 5;

  function new(gib_tb_env env_i, string name_i);
    super.new(env_i, name_i);
  endfunction

  // One APB4 transfer with the given PSTRB (the agent always drives 4'hf on writes)
  task xfer(bit wr, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
            output logic [31:0] rdata, output bit slverr);
    int unsigned n;
    bit          ok;
    @(posedge env.apb.vif.pclk);
    env.apb.vif.psel    <= 1'b1;
    env.apb.vif.penable <= 1'b0;
    env.apb.vif.pwrite  <= wr;
    env.apb.vif.paddr   <= addr;
    env.apb.vif.pwdata  <= wdata;
    env.apb.vif.pstrb   <= strb;
    env.apb.vif.pprot   <= 3'($urandom % 8);
    @(posedge env.apb.vif.pclk);
    env.apb.vif.penable <= 1'b1;
    n      = 0;
    ok     = 1'b0;
    rdata  = '0;
    slverr = 1'b0;
    while (n < 64) begin
      @(posedge env.apb.vif.pclk);
      n++;
      if (env.apb.vif.pready) begin
        ok     = 1'b1;
        rdata  = env.apb.vif.prdata;
        slverr = env.apb.vif.pslverr;
        break;
      end
    end
    env.apb.drive_idle();
    check(ok, $sformatf("no PREADY within 64 pclk cycles, addr %03h", addr));
  endtask

  // Read expecting a value (under a mask) and no PSLVERR
  task rd_exp(logic [11:0] addr, logic [31:0] exp, logic [31:0] mask, string what);
    logic [31:0] rd;
    bit          err;
    xfer(1'b0, addr, '0, 4'h0, rd, err);
    check(!err, $sformatf("%s: read of %03h answered PSLVERR", what, addr));
    check((rd & mask) == (exp & mask), $sformatf(
          "%s: register %03h reads %08h, expected %08h (mask %08h)", what, addr, rd, exp, mask));
  endtask

  // Access expecting PSLVERR and PRDATA 0
  task acc_err(bit wr, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb, string what);
    logic [31:0] rd;
    bit          err;
    xfer(wr, addr, wdata, strb, rd, err);
    check(err, $sformatf(
          "%s: %s of %03h (pstrb %h) answered without PSLVERR",
          what,
          wr ? "write" : "read",
          addr,
          strb
          ));
    check(rd == 0, $sformatf("%s: PSLVERR read of %03h returned %08h, not 0", what, addr, rd));
  endtask

  // Write expecting no PSLVERR
  task wr_ok(logic [11:0] addr, logic [31:0] wdata, string what);
    logic [31:0] rd;
    bit          err;
    xfer(1'b1, addr, wdata, 4'hf, rd, err);
    check(!err, $sformatf("%s: write of %08h to %03h answered PSLVERR", what, wdata, addr));
  endtask

  function logic [11:0] err_reg(int unsigned k, int unsigned r);
    return R_ERR_INFO0 + 12'(16 * k + 4 * r);
  endfunction

  // Q_POLICY: CLEAN_FIRST as given, DENY_PENDING 0; staged, so applied by CFG_APPLY
  task set_policy(bit clean_first);
    reg_wr_chk(R_Q_POLICY, 32'(clean_first), 32'(clean_first));
    reg_wr(R_CFG_APPLY, 32'h1);
  endtask

  // Waits up to n pclk cycles for the irq pin to take a level; false if it did not
  task wait_irq(bit level, int unsigned n, output bit seen);
    seen = 1'b0;
    for (int unsigned i = 0; i < n && !seen; i++) begin
      @(posedge env.apb.vif.pclk);
      seen = env.apb.vif.irq === level;
    end
  endtask
endclass
