// gib_mem_tb_sb: scoreboard and ID ledger of the memory interface testbench.
//
// Function: follows every master ID through its life, from the specification (Miss request,
//   Fill, Writeback, Write done from memory, Errors): a read ID is the MSHR index of a miss the
//   memory interface took; its AR must carry that ID and line; the fill must carry the line's
//   data and worst response (DECERR over SLVERR over OKAY, EXOKAY as OKAY) assembled by the
//   memory model, to the bank in the ID's upper bits. A write ID is the victim index of a
//   writeback presented (the AW may precede the handshake); its AW and W beats must carry that
//   ID, line, data and WUSER poison; its B response must come back as write done to the owning
//   bank with the same response. Every SLVERR or DECERR must give one error event
//   (ERR_MEM_READ, ERR_MEM_WRITE) with the ID's bank and line, way, word and syndrome zero,
//   within err_deadline cycles. Fills and write dones must follow their last R beat or B within
//   lat_max cycles (fills never wait); the top checks that the latency never varies. Cover
//   counts: reads with beats in flight at once (interleave depth), read errors on the first and
//   on the last beat of a line, lines with SLVERR before DECERR and with DECERR before SLVERR.
// Latency, handshakes: none (methods called by the bank stand-ins, the memory model and the top).
class gib_mem_tb_sb;
  localparam int unsigned NID = 1 << gib_pkg::MID_W;

  typedef enum int {
    RD_IDLE,
    RD_TAKEN,  // miss taken by the memory interface
    RD_AR,  // AR issued, beats arriving
    RD_DONE  // last beat sent, fill expected
  } rd_state_e;

  typedef enum int {
    WR_IDLE,
    WR_PRES,  // writeback presented by the bank (it may be taken before or after its AW)
    WR_AW,  // AW issued
    WR_B  // B sent, write done expected
  } wr_state_e;

  typedef struct {
    gib_pkg::err_kind_e              kind;
    int unsigned                     bank;
    logic [gib_pkg::LINE_ADDR_W-1:0] line;
    int unsigned                     id;
    longint                          due;
  } err_exp_t;

  gib_pkg::cfg_t cfg;
  int unsigned mshr_bits;
  int unsigned vb_bits;
  int unsigned beats;
  int unsigned mw;
  // Read ledger
  rd_state_e rd_state[NID];
  logic [gib_pkg::LINE_ADDR_W-1:0] rd_line[NID];
  logic [gib_pkg::LINE_BITS-1:0] rd_data[NID];
  gib_pkg::axi_resp_e rd_resp[NID];
  bit rd_err_seen[NID];
  gib_pkg::axi_resp_e rd_first_err[NID];
  longint rd_last_cyc[NID];
  longint rd_taken_cyc[NID];
  // Write ledger
  wr_state_e wr_state[NID];
  logic [gib_pkg::LINE_ADDR_W-1:0] wr_line[NID];
  logic [gib_pkg::LINE_BITS-1:0] wr_data[NID];
  logic [gib_pkg::WORDS_PER_LINE-1:0] wr_poison[NID];
  gib_pkg::axi_resp_e wr_resp[NID];
  bit wr_taken[NID];
  longint wr_b_cyc[NID];
  longint wr_taken_cyc[NID];
  // Error events expected
  err_exp_t err_q[$];
  int unsigned err_deadline;
  int unsigned lat_max;
  // Statistics
  longint fills;
  longint fill_errors;
  longint dones;
  longint done_errors;
  longint err_events;
  int unsigned max_fill_lat;
  int unsigned max_done_lat;
  int unsigned min_fill_lat;
  int unsigned min_done_lat;
  int unsigned partial;  // reads with some but not all beats received
  int unsigned max_partial;
  longint err_first_beat;
  longint err_last_beat;
  longint slv_then_dec;
  longint dec_then_slv;
  int unsigned errors;
  string first_error;
  int unsigned kinds[string];

  function new(gib_pkg::cfg_t cfg_i);
    cfg            = cfg_i;
    mshr_bits      = $clog2(cfg.mshrs_per_bank);
    vb_bits        = $clog2(cfg.victims_per_bank);
    beats          = gib_pkg::cfg_mem_beats(cfg);
    mw             = cfg.mem_data_w;
    err_deadline   = 64;
    lat_max        = 4;
    fills          = 0;
    fill_errors    = 0;
    dones          = 0;
    done_errors    = 0;
    err_events     = 0;
    max_fill_lat   = 0;
    max_done_lat   = 0;
    min_fill_lat   = 32'hffff_ffff;
    min_done_lat   = 32'hffff_ffff;
    partial        = 0;
    max_partial    = 0;
    err_first_beat = 0;
    err_last_beat  = 0;
    slv_then_dec   = 0;
    dec_then_slv   = 0;
    errors         = 0;
    first_error    = "";
    for (int unsigned i = 0; i < NID; i++) begin
      rd_state[i] = RD_IDLE;
      wr_state[i] = WR_IDLE;
    end
  endfunction

  // Reset of the memory interface (and of the memory with it): every read and write in flight
  // is lost, no error event is due any more
  function void reset();
    for (int unsigned i = 0; i < NID; i++) begin
      rd_state[i] = RD_IDLE;
      wr_state[i] = WR_IDLE;
    end
    err_q.delete();
    partial = 0;
  endfunction

  // Counts every error, prints the first few of each kind (the message up to its first digit)
  function void error(longint now, string msg);
    string       kind;
    int unsigned n;
    errors++;
    if (errors == 1) first_error = msg;
    n = 0;
    while (n < msg.len() && !(msg[n] inside {["0" : "9"]})) n++;
    kind = msg.substr(0, (n == 0) ? 0 : n - 1);
    if (!kinds.exists(kind)) kinds[kind] = 0;
    kinds[kind]++;
    if (kinds[kind] <= 3) $display("[%0d] ERROR: %s", now, msg);
  endfunction

  function int unsigned rd_bank(int unsigned id);
    return id >> mshr_bits;
  endfunction

  function int unsigned wr_bank(int unsigned id);
    return id >> vb_bits;
  endfunction

  // Worst response of a line: DECERR over SLVERR over OKAY; EXOKAY from memory counts as OKAY
  static function gib_pkg::axi_resp_e worse(gib_pkg::axi_resp_e a, gib_pkg::axi_resp_e b);
    if (a == gib_pkg::RESP_DECERR || b == gib_pkg::RESP_DECERR) return gib_pkg::RESP_DECERR;
    if (a == gib_pkg::RESP_SLVERR || b == gib_pkg::RESP_SLVERR) return gib_pkg::RESP_SLVERR;
    return gib_pkg::RESP_OKAY;
  endfunction

  static function bit is_err(logic [1:0] r);
    return r[1];
  endfunction

  function bit rd_busy();
    for (int unsigned i = 0; i < NID; i++) if (rd_state[i] != RD_IDLE) return 1'b1;
    return 1'b0;
  endfunction

  function bit wr_busy();
    for (int unsigned i = 0; i < NID; i++) if (wr_state[i] != WR_IDLE) return 1'b1;
    return 1'b0;
  endfunction

  // A writeback presented or taken whose AW has not been issued yet, other than on_aw (the ID on
  // the AW channel this cycle, -1 if none): an address on the channel no longer waits for the
  // choice between AR and AW
  function bit wr_waiting_aw(int on_aw);
    for (int i = 0; i < NID; i++) if (wr_state[i] == WR_PRES && i != on_aw) return 1'b1;
    return 1'b0;
  endfunction

  // ----- bank side --------------------------------------------------------------------------
  function void miss_taken(longint now, int unsigned bank, gib_pkg::miss_req_t m);
    int unsigned id;
    id = m.mshr_id;
    if (rd_bank(id) != bank || id >= cfg.num_banks * cfg.mshrs_per_bank) begin
      error(now, $sformatf("bank %0d sent MSHR ID %0d of another bank (stand-in fault)", bank, id));
    end
    if (rd_state[id] != RD_IDLE) begin
      error(now, $sformatf("miss for read ID %0d taken while its read is in flight", id));
    end
    rd_state[id]     = RD_TAKEN;
    rd_line[id]      = m.line_addr;
    rd_err_seen[id]  = 1'b0;
    rd_taken_cyc[id] = now;
  endfunction

  // The bank starts presenting a writeback. A sink may read a presented flit before it takes
  // it (the source holds it stable), so the AW may come before the handshake.
  function void wb_presented(longint now, int unsigned bank, gib_pkg::wb_t w);
    int unsigned id;
    id = w.vb_id;
    if (wr_state[id] != WR_IDLE) begin
      error(now, $sformatf("writeback for write ID %0d presented while its write is in flight", id
            ));
    end
    wr_state[id]     = WR_PRES;
    wr_taken[id]     = 1'b0;
    wr_line[id]      = w.line_addr;
    wr_data[id]      = w.data;
    wr_poison[id]    = w.poison;
    wr_taken_cyc[id] = now;
  endfunction

  function void wb_taken(longint now, int unsigned bank, gib_pkg::wb_t w);
    int unsigned id;
    id = w.vb_id;
    if (wr_state[id] == WR_IDLE || wr_taken[id]) begin
      error(now, $sformatf("writeback for write ID %0d taken twice or never presented", id));
    end
    wr_taken[id] = 1'b1;
  endfunction

  // Returns 1 when the fill completes the bank's MSHR (the stand-in frees it)
  function bit fill_seen(longint now, int unsigned bank, gib_pkg::fill_t f);
    int unsigned id;
    int unsigned lat;
    id = f.mshr_id;
    if (rd_bank(id) != bank) begin
      error(now, $sformatf(
            "fill for read ID %0d (bank %0d) presented to bank %0d", id, rd_bank(id), bank));
      return 1'b0;
    end
    if (rd_state[id] != RD_DONE) begin
      error(now, $sformatf(
            "fill for read ID %0d before its last R beat (state %0d)", id, rd_state[id]));
      return 1'b0;
    end
    if (f.data != rd_data[id]) begin
      error(now, $sformatf("fill for read ID %0d (line 0x%09h) carries wrong data", id, rd_line[id]
            ));
    end
    if (f.resp != rd_resp[id]) begin
      error(now, $sformatf(
            "fill for read ID %0d has response %0d, expected worst %0d", id, f.resp, rd_resp[id]));
    end
    lat = now - rd_last_cyc[id];
    if (lat > max_fill_lat) max_fill_lat = lat;
    if (lat < min_fill_lat) min_fill_lat = lat;
    if (lat > lat_max) begin
      error(now, $sformatf(
            "fill for read ID %0d %0d cycles after its last beat (at most %0d)", id, lat, lat_max));
    end
    fills++;
    if (is_err(rd_resp[id])) fill_errors++;
    rd_state[id] = RD_IDLE;
    return 1'b1;
  endfunction

  function bit done_seen(longint now, int unsigned bank, gib_pkg::mem_wr_done_t d);
    int unsigned id;
    int unsigned lat;
    id = d.vb_id;
    if (wr_bank(id) != bank) begin
      error(now, $sformatf(
            "write done for write ID %0d (bank %0d) presented to bank %0d", id, wr_bank(id), bank));
      return 1'b0;
    end
    if (wr_state[id] != WR_B) begin
      error(now, $sformatf("write done for write ID %0d without its B (state %0d)", id, wr_state[id]
            ));
      return 1'b0;
    end
    if (d.resp != wr_resp[id]) begin
      error(now, $sformatf(
            "write done for write ID %0d has response %0d, B had %0d", id, d.resp, wr_resp[id]));
    end
    lat = now - wr_b_cyc[id];
    if (lat > max_done_lat) max_done_lat = lat;
    if (lat < min_done_lat) min_done_lat = lat;
    if (lat > lat_max) begin
      error(now, $sformatf(
            "write done for write ID %0d %0d cycles after its B (at most %0d)", id, lat, lat_max));
    end
    dones++;
    if (is_err(wr_resp[id])) done_errors++;
    wr_state[id] = WR_IDLE;
    return 1'b1;
  endfunction

  // ----- memory side ------------------------------------------------------------------------
  function void ar_seen(longint now, int unsigned id, logic [gib_pkg::ADDR_W-1:0] addr);
    if (id >= NID || rd_state[id] == RD_AR || rd_state[id] == RD_DONE) begin
      error(now, $sformatf("AR with read ID %0d while that ID is outstanding", id));
      return;
    end
    if (rd_state[id] != RD_TAKEN) begin
      error(now, $sformatf("AR with read ID %0d that matches no miss taken", id));
      return;
    end
    if (addr != {rd_line[id], 6'b0}) begin
      error(now, $sformatf("AR ID %0d address 0x%010h, miss line 0x%09h", id, addr, rd_line[id]));
    end
    rd_state[id] = RD_AR;
    rd_data[id]  = '0;
    rd_resp[id]  = gib_pkg::RESP_OKAY;
  endfunction

  // One R beat accepted by the master
  function void r_beat(longint now, int unsigned id, int unsigned beat, logic [255:0] data,
                       gib_pkg::axi_resp_e resp, bit last);
    if (rd_state[id] != RD_AR) begin
      error(now, $sformatf("memory model sent a beat for read ID %0d not in flight", id));
      return;
    end
    for (int unsigned i = 0; i < mw; i++) rd_data[id][beat*mw+i] = data[i];
    rd_resp[id] = worse(rd_resp[id], resp);
    if (beat == 0 && !last) begin
      partial++;
      if (partial > max_partial) max_partial = partial;
    end
    if (last && beat != 0) partial--;
    if (is_err(resp) && beat == 0) err_first_beat++;
    if (is_err(resp) && beat == beats - 1) err_last_beat++;
    if (is_err(resp) && rd_err_seen[id] && resp != rd_first_err[id]) begin
      if (resp == gib_pkg::RESP_DECERR) slv_then_dec++;
      else dec_then_slv++;
    end
    if (is_err(resp) && !rd_err_seen[id]) begin
      rd_err_seen[id]  = 1'b1;
      rd_first_err[id] = resp;
      // Expected from the first failing beat on; due err_deadline cycles after the last beat
      expect_err(now, gib_pkg::ERR_MEM_READ, rd_bank(id), rd_line[id], id);
      err_q[$].due = -1;
    end
    if (last) begin
      rd_state[id]    = RD_DONE;
      rd_last_cyc[id] = now;
      foreach (err_q[i]) begin
        if (err_q[i].kind == gib_pkg::ERR_MEM_READ && err_q[i].id == id && err_q[i].due < 0) begin
          err_q[i].due = now + err_deadline;
        end
      end
    end
  endfunction

  function void aw_seen(longint now, int unsigned id, logic [gib_pkg::ADDR_W-1:0] addr);
    if (id >= NID || wr_state[id] != WR_PRES) begin
      error(now, $sformatf(
            "AW with write ID %0d that matches no writeback waiting for AW (%0d)",
            id,
            (id < NID) ? wr_state[id] : 0
            ));
      return;
    end
    if (addr != {wr_line[id], 6'b0}) begin
      error(now, $sformatf("AW ID %0d address 0x%010h, writeback line 0x%09h", id, addr, wr_line[id]
            ));
    end
    wr_state[id] = WR_AW;
  endfunction

  // One W beat assigned to write ID id (in AW order): data, strobes, WLAST and WUSER poison
  function void w_beat(longint now, int unsigned id, int unsigned beat, logic [255:0] data,
                       logic [31:0] strb, bit last, logic [3:0] user);
    int unsigned wpb;
    wpb = mw / 64;
    for (int unsigned i = 0; i < mw; i++) begin
      if (data[i] !== wr_data[id][beat*mw+i]) begin
        error(now, $sformatf(
              "W beat %0d of write ID %0d (line 0x%09h) carries wrong data", beat, id, wr_line[id]
              ));
        break;
      end
    end
    for (int unsigned i = 0; i < mw / 8; i++) begin
      if (strb[i] !== 1'b1) begin
        error(now, $sformatf("W beat %0d of write ID %0d without all strobes", beat, id));
        break;
      end
    end
    if (last != (beat == beats - 1)) begin
      error(now, $sformatf("WLAST %0d on beat %0d of write ID %0d", last, beat, id));
    end
    for (int unsigned j = 0; j < wpb; j++) begin
      if (user[j] !== wr_poison[id][beat*wpb+j]) begin
        error(now, $sformatf(
              "WUSER[%0d] %b on beat %0d of write ID %0d, poison of word %0d is %b",
              j,
              user[j],
              beat,
              id,
              beat * wpb + j,
              wr_poison[id][beat*wpb+j]
              ));
      end
    end
  endfunction

  function void b_sent(longint now, int unsigned id, gib_pkg::axi_resp_e resp);
    if (wr_state[id] != WR_AW) error(now, $sformatf("memory model B for write ID %0d", id));
    wr_state[id] = WR_B;
    wr_resp[id]  = resp;
    wr_b_cyc[id] = now;
    if (is_err(resp)) expect_err(now, gib_pkg::ERR_MEM_WRITE, wr_bank(id), wr_line[id], id);
  endfunction

  // ----- error events -----------------------------------------------------------------------
  function void expect_err(longint now, gib_pkg::err_kind_e kind, int unsigned bank,
                           logic [gib_pkg::LINE_ADDR_W-1:0] line, int unsigned id);
    err_exp_t e;
    e.kind = kind;
    e.bank = bank;
    e.line = line;
    e.id   = id;
    e.due  = now + err_deadline;
    err_q.push_back(e);
  endfunction

  function void err_event(longint now, gib_pkg::err_event_t ev);
    int found;
    found = -1;
    err_events++;
    foreach (err_q[i]) begin
      if (found < 0 && err_q[i].kind == ev.kind && err_q[i].bank == ev.bank &&
          err_q[i].line == ev.line_addr) begin
        found = i;
      end
    end
    if (found < 0) begin
      error(now, $sformatf(
            "unexpected error event kind %0d bank %0d line 0x%09h", ev.kind, ev.bank, ev.line_addr
            ));
      return;
    end
    err_q.delete(found);
    if (ev.way != 0 || ev.word != 0 || ev.syndrome != 0) begin
      error(now, $sformatf(
            "memory error event kind %0d with way %0d word %0d syndrome %0d (not 0)",
            ev.kind,
            ev.way,
            ev.word,
            ev.syndrome
            ));
    end
  endfunction

  // Every read and write ID completes within limit cycles of being taken
  function void check_stuck(longint now, longint limit);
    for (int unsigned i = 0; i < NID; i++) begin
      if (rd_state[i] != RD_IDLE && now - rd_taken_cyc[i] == limit) begin
        error(now, $sformatf(
              "read ID %0d not filled %0d cycles after its miss (state %0d)", i, limit, rd_state[i]
              ));
      end
      if (wr_state[i] != WR_IDLE && now - wr_taken_cyc[i] == limit) begin
        error(now, $sformatf(
              "write ID %0d not done %0d cycles after its writeback (state %0d)",
              i,
              limit,
              wr_state[i]
              ));
      end
    end
  endfunction

  function void check_deadlines(longint now);
    foreach (err_q[i]) begin
      if (err_q[i].due == now) begin
        error(now, $sformatf(
              "error event kind %0d bank %0d line 0x%09h missing after %0d cycles",
              err_q[i].kind,
              err_q[i].bank,
              err_q[i].line,
              err_deadline
              ));
      end
    end
  endfunction
endclass
