// gib_port_pwr_chk: checker of a slave port's power outputs, bound to every gib_port.
//
// Function: an independent count of the port's accepted transactions, from its AXI pins only:
//   an AR handshake opens a read, an AW handshake a write (and a read for an atomic with read
//   data), the R handshake with RLAST closes a read, the B handshake a write. The counts are
//   registers, so in a cycle they hold the handshakes of the cycles before it. Checks
//   (Interfaces, gib_pwr_port_if): inflight is high in every cycle in which a transaction is
//   open (from the cycle after its AR or AW handshake to the cycle of its last R beat or its B
//   handshake); inflight is low in every cycle in which none is open, even in the cycle of a
//   handshake (it comes from registers, not from the AXI inputs); inflight implies busy and an
//   AR or AW waiting implies busy; ARREADY and AWREADY are low in every cycle hold is high; no
//   output unknown out of reset.
//   Read data of an atomic: AtomicLoad, AtomicSwap and AtomicCompare certainly return R beats
//   (counted for "inflight high"); the other type-11 encodings are reserved and may be answered
//   on R as well (counted for "inflight low"), so each property uses the count that cannot
//   make it fail on a correct port. The read counts saturate at zero.
// Latency, handshakes: observes only.
module gib_port_pwr_chk (
    input logic                           clk,
    input logic                           rst_n,
    // AXI handshakes of the slave port
    input logic                           s_arvalid,
    input logic                           s_arready,
    input logic                           s_awvalid,
    input logic                           s_awready,
    input logic [gib_pkg::AXI_ATOP_W-1:0] s_awatop,
    input logic                           s_rvalid,
    input logic                           s_rready,
    input logic                           s_rlast,
    input logic                           s_bvalid,
    input logic                           s_bready,
    // Power port
    input logic                           hold,
    input logic                           busy,
    input logic                           inflight
);
  import gib_pkg::*;

  logic        ar_hs;
  logic        aw_hs;
  logic        rlast_hs;
  logic        b_hs;
  logic        aw_rd_sure;  // atomic that returns read data
  logic        aw_rd_may;  // atomic that may return read data (type 1x)
  int unsigned rd_sure_q;  // reads open, counting only atomics sure to return data
  int unsigned rd_may_q;  // reads open, counting every atomic that may return data
  int unsigned wr_q;  // writes open

  assign ar_hs = s_arvalid && s_arready;
  assign aw_hs = s_awvalid && s_awready;
  assign rlast_hs = s_rvalid && s_rready && s_rlast;
  assign b_hs = s_bvalid && s_bready;
  assign aw_rd_sure = (s_awatop[5:4] == ATOP_TYPE_LOAD) || (s_awatop == ATOP_SWAP) ||
      (s_awatop == ATOP_COMPARE);
  assign aw_rd_may = s_awatop[5];

  function automatic int unsigned rd_next(int unsigned cur, bit opened_ar, bit opened_aw,
                                          bit closed);
    int unsigned n;
    n = cur + int'(opened_ar) + int'(opened_aw);
    if (closed && n != 0) n--;
    return n;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_sure_q <= 0;
      rd_may_q  <= 0;
      wr_q      <= 0;
    end else begin
      rd_sure_q <= rd_next(rd_sure_q, ar_hs, aw_hs && aw_rd_sure, rlast_hs);
      rd_may_q  <= rd_next(rd_may_q, ar_hs, aw_hs && aw_rd_may, rlast_hs);
      wr_q      <= wr_q + int'(aw_hs) - int'(b_hs && wr_q + int'(aw_hs) != 0);
    end
  end

  a_inflight_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({inflight, busy}))
  else $error("gib_port_pwr_chk: inflight or busy unknown");

  a_inflight_open :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_sure_q != 0 || wr_q != 0) |-> inflight)
  else
    $error(
        "gib_port_pwr_chk: inflight low with %0d reads and %0d writes accepted and not finished",
        rd_sure_q,
        wr_q
    );

  a_inflight_none :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_may_q == 0 && wr_q == 0) |-> !inflight)
  else $error("gib_port_pwr_chk: inflight high with no transaction accepted and open");

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) inflight || s_arvalid || s_awvalid |-> busy)
  else $error("gib_port_pwr_chk: busy low with a transaction in flight or an address waiting");

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !s_arready && !s_awready)
  else $error("gib_port_pwr_chk: ARREADY or AWREADY high while hold is high");

endmodule

bind gib_port gib_port_pwr_chk u_gib_port_pwr_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .s_arvalid(s_arvalid),
    .s_arready(s_arready),
    .s_awvalid(s_awvalid),
    .s_awready(s_awready),
    .s_awatop (s_awatop),
    .s_rvalid (s_rvalid),
    .s_rready (s_rready),
    .s_rlast  (s_rlast),
    .s_bvalid (s_bvalid),
    .s_bready (s_bready),
    .hold     (pwr.hold),
    .busy     (pwr.busy),
    .inflight (pwr.inflight)
);
