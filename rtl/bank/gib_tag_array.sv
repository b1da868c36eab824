// gib_tag_array: tag RAMs of one bank, one gib_ram_1p per way, and the reset sweep.
//
// Function: entry = {parity, fill latency[7:0], prefetched, dirty, valid, tag} (the tag pipeline
//   packs and checks it). A read (rd_en) reads the set in every powered way; a write (wr_en per
//   way) writes one set in the ways selected, each with its own entry. After reset a sweep
//   writes the all-zero entry (invalid, even parity) to every set of every way; init_busy is
//   high until the sweep ends and reads and writes are ignored meanwhile.
// Latency: read data (rd_entry) in the cycle after rd_en. A write takes effect at the edge.
// Handshakes: none. Reads and writes in the same cycle are not allowed (the pipeline schedules
//   tag writes into T1 bubbles); a way not powered or in retention is never enabled.
module gib_tag_array #(
    parameter string         CONFIG = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG    = gib_pkg::cfg_by_name(CONFIG)
) (
    // Clock and reset
    input  logic                                                                  clk,
    input  logic                                                                  rst_n,
    // Read (T1), data in T2
    input  logic                                                                  rd_en,
    input  logic [gib_pkg::cfg_set_w(CFG)-1:0]                                    rd_set,
    output logic [           CFG.num_ways-1:0][gib_pkg::cfg_tag_entry_w(CFG)-1:0] rd_entry,
    // Write (T4)
    input  logic [           CFG.num_ways-1:0]                                    wr_en,
    input  logic [gib_pkg::cfg_set_w(CFG)-1:0]                                    wr_set,
    input  logic [           CFG.num_ways-1:0][gib_pkg::cfg_tag_entry_w(CFG)-1:0] wr_entry,
    // Initialisation sweep
    output logic                                                                  init_busy,
    // Power control
    input  logic                                                                  retain,
    input  logic [           CFG.num_ways-1:0]                                    way_power_en
);

  localparam int unsigned Ways = CFG.num_ways;
  localparam int unsigned SetW = gib_pkg::cfg_set_w(CFG);
  localparam int unsigned EntryW = gib_pkg::cfg_tag_entry_w(CFG);
  localparam logic [SetW-1:0] LastSet = SetW'(CFG.sets_per_bank - 1);

  if (!gib_pkg::cfg_check(CFG)) begin : g_cfg_check
    $error("gib_tag_array: illegal configuration");
  end

  logic            init_q;
  logic [SetW-1:0] init_set_q;

  // Sweep: one set per cycle, all ways at once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_q     <= 1'b1;
      init_set_q <= '0;
    end else if (init_q && !retain) begin
      init_set_q <= init_set_q + SetW'(1'b1);
      if (init_set_q == LastSet) init_q <= 1'b0;
    end
  end

  assign init_busy = init_q;

  for (genvar w = 0; w < Ways; w++) begin : g_way
    logic              ce;
    logic              we;
    logic [  SetW-1:0] addr;
    logic [EntryW-1:0] wdata;

    always_comb begin
      ce    = 1'b0;
      we    = 1'b0;
      addr  = rd_set;
      wdata = wr_entry[w];
      if (init_q) begin
        ce    = 1'b1;
        we    = 1'b1;
        addr  = init_set_q;
        wdata = '0;
      end else if (wr_en[w]) begin
        ce   = 1'b1;
        we   = 1'b1;
        addr = wr_set;
      end else if (rd_en) begin
        ce = 1'b1;
      end
      if (retain || !way_power_en[w]) ce = 1'b0;
    end

    gib_ram_1p #(
        .DEPTH(CFG.sets_per_bank),
        .WIDTH(EntryW)
    ) u_ram (
        .clk     (clk),
        .ce      (ce),
        .we      (we),
        .addr    (addr),
        .wdata   (wdata),
        .rdata   (rd_entry[w]),
        .retain  (retain),
        .power_en(way_power_en[w])
    );
  end

endmodule
