// gib_apb_master: APB4 requester agent (AMBA APB Protocol Specification, APB4).
//
// Function: read() and write() tasks run one transfer each: setup phase (PSEL), access phase
//   (PENABLE) held until PREADY, result PRDATA and PSLVERR; wait_states holds the access
//   cycles with PREADY low of the last transfer. A transfer that sees no PREADY within timeout
//   pclk cycles ends with a logged error.
// Timing: drives after a rising pclk edge (non-blocking), samples PREADY at rising edges.
class gib_apb_master;
  virtual gib_apb_if vif;
  string             name;
  int unsigned       timeout;
  int unsigned       wait_states;  // access cycles with PREADY low, last transfer

  function new(string name_i, virtual gib_apb_if vif_i);
    name        = name_i;
    vif         = vif_i;
    timeout     = 64;
    wait_states = 0;
  endfunction

  function void drive_idle();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endfunction

  task transfer(bit wr, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                output bit slverr, output bit ok);
    int unsigned n;
    @(posedge vif.pclk);
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= wr;
    vif.paddr   <= addr;
    vif.pwdata  <= wdata;
    vif.pstrb   <= wr ? 4'hf : 4'h0;
    vif.pprot   <= 3'b000;
    @(posedge vif.pclk);
    vif.penable <= 1'b1;
    n      = 0;
    ok     = 1'b0;
    rdata  = '0;
    slverr = 1'b0;
    while (n < timeout) begin
      @(posedge vif.pclk);
      n++;
      if (vif.pready) begin
        wait_states = n - 1;
        ok          = 1'b1;
        rdata       = vif.prdata;
        slverr      = vif.pslverr;
        break;
      end
    end
    drive_idle();
    if (!ok)
      gib_dv_log::error(name, $sformatf("no PREADY within %0d cycles, addr %03h", timeout, addr));
  endtask

  task read(logic [11:0] addr, output logic [31:0] rdata, output bit slverr);
    bit ok;
    transfer(1'b0, addr, '0, rdata, slverr, ok);
  endtask

  task write(logic [11:0] addr, logic [31:0] wdata, output bit slverr);
    logic [31:0] unused;
    bit          ok;
    transfer(1'b1, addr, wdata, unused, slverr, ok);
  endtask
endclass
