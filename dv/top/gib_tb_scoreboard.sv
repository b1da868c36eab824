// gib_tb_scoreboard: connects the agents and the memory slave to the reference model.
//
// Function: an observer attached to every master agent and to the memory slave. It forwards
//   port events (write start, AR, R beats, B) and memory bursts to gib_ref_model, checks that
//   memory writes carry no WUSER poison while no ECC error is injected, and counts completed
//   bursts and error responses per port for the tests' reports.
// Timing: events arrive as the agents sample them; tick() runs the model once per cycle after
//   every agent has stepped.
class gib_tb_scoreboard extends gib_dv_agents_pkg::gib_axi_observer;
  gib_dv_model_pkg::gib_ref_model model;
  bit                             expect_no_poison;
  longint                         rd_bursts        [8];
  longint                         wr_bursts        [8];
  longint                         rd_err_beats;
  longint                         wr_err_resps;
  longint                         mem_rd_bursts;
  longint                         mem_wr_bursts;
  longint                         poisoned_words;
  // Diagnosis: +trace_line=HEX prints every port and memory burst touching that line
  longint                         trace_line;

  function new(gib_dv_model_pkg::gib_ref_model m);
    model            = m;
    expect_no_poison = 1'b1;
    rd_err_beats     = 0;
    wr_err_resps     = 0;
    mem_rd_bursts    = 0;
    mem_wr_bursts    = 0;
    poisoned_words   = 0;
    if (!$value$plusargs("trace_line=%h", trace_line)) trace_line = -1;
    trace_line = trace_line >> 6;
    foreach (rd_bursts[i]) begin
      rd_bursts[i] = 0;
      wr_bursts[i] = 0;
    end
  endfunction

  // Diagnosis trace of a burst that touches the traced line
  function void trace(string what, gib_dv_agents_pkg::gib_axi_txn t, longint cyc);
    string r;
    if (trace_line < 0) return;
    if ((t.lo_addr() >> 6) > trace_line || (t.hi_addr() >> 6) < trace_line) return;
    r = "";
    if (t.is_write) r = $sformatf(" bresp %0d", t.bresp);
    else foreach (t.rresp[i]) r = {r, $sformatf(" %0d", t.rresp[i])};
    gib_dv_log::info("trace", $sformatf(
                     "cycle %0d %s %s start %0d addr %0d done %0d resp%s",
                     cyc,
                     what,
                     t.sprint(),
                     t.t_start,
                     t.t_addr,
                     t.t_done,
                     r
                     ));
  endfunction

  virtual function void write_start(gib_dv_agents_pkg::gib_axi_txn t, longint cyc);
    trace("write start", t, cyc);
    model.write_start(t);
  endfunction

  virtual function void write_done(gib_dv_agents_pkg::gib_axi_txn t, longint cyc);
    wr_bursts[t.port%8]++;
    if (t.bresp != 0) wr_err_resps++;
    trace("write done", t, cyc);
    model.write_done(t);
  endfunction

  virtual function void read_addr(gib_dv_agents_pkg::gib_axi_txn t, longint cyc);
    trace("read addr", t, cyc);
    model.read_addr(t);
  endfunction

  virtual function void read_beat(gib_dv_agents_pkg::gib_axi_txn t, int unsigned beat, longint cyc);
    if (t.rresp[beat] != 0) rd_err_beats++;
    model.read_beat(t, beat);
  endfunction

  virtual function void read_done(gib_dv_agents_pkg::gib_axi_txn t, longint cyc);
    rd_bursts[t.port%8]++;
    trace("read done", t, cyc);
    model.read_done(t);
  endfunction

  virtual function void mem_read(gib_dv_agents_pkg::gib_axi_txn t, longint cyc);
    mem_rd_bursts++;
    trace("memory read", t, cyc);
    model.mem_read(t, cyc);
  endfunction

  virtual function void mem_write(gib_dv_agents_pkg::gib_axi_txn t, longint cyc);
    mem_wr_bursts++;
    trace("memory write", t, cyc);
    for (int unsigned n = 0; n < t.beats(); n++) begin
      for (int unsigned w = 0; w < t.bus_bytes / 8; w++) begin
        if (t.wuser[n][w] && t.wstrb[n][w*8+:8] != 0) begin
          poisoned_words++;
          if (expect_no_poison)
            gib_dv_log::error(
                "scoreboard", $sformatf(
                "memory write %s beat %0d word %0d poisoned with no ECC error", t.sprint(), n, w));
        end
      end
    end
    model.mem_write(t);
  endfunction

  function void tick(longint cyc);
    model.process(cyc);
  endfunction
endclass
